#!/usr/bin/env python3
# =============================================================================
# check_regs_header.py
# Committed register header matches its generator
# =============================================================================

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

result = subprocess.run([sys.executable, str(ROOT / "sw" / "gen_regs_header.py"), "--check"],
                        capture_output=True, text=True)
print(result.stdout, end="")
print(result.stderr, end="", file=sys.stderr)
sys.exit(result.returncode)
