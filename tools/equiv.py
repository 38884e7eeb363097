#!/usr/bin/env python3
# =============================================================================
# equiv.py
# eqcheck proofs of a routed block, whole or by unit
# =============================================================================

# A block is proved whole against its RTL, or, with --units, in a chain:
#   layout  the synthesized netlist against the routed netlist
#   top     the RTL against the synthesized top, with the units as black boxes
#   UNIT    the RTL of each unit against its module in the synthesized netlist
# The synthesis must keep the ports of every unit (SYNTH_UNIT_BORDERS in
# tools/synth.tcl), so the boxes of the top proof are the modules proved alone.
# Every proof gets what is left of one wall budget. The block passes only if
# every proof exits 0.

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

MODULE = re.compile(r"^module\s+(\S+)\s*\(", re.M)
INSTANCE = re.compile(r"^(\s*)(\\?)(\S+?)(\$\d+)?(\s+)(?=\S+\s*\()", re.M)


def quoted(names):
    return "[" + ", ".join(f"'{name}'" for name in names) + "]"


def modules(netlist):
    """Each module of a netlist by name, with its text up to endmodule."""
    found = {}
    for match in MODULE.finditer(netlist):
        end = netlist.index("endmodule", match.end())
        found[match.group(1).lstrip("\\")] = netlist[match.start():end + len("endmodule")]
    return found


def base_name(module):
    """The module of the text that a variant (m$1) was built from."""
    return re.sub(r"\$\d+$", "", module)


def boxed(text, kept):
    """A module whose instances of kept variants name the kept module, and the
    kept modules that it instantiates."""
    used = set()

    def rename(match):
        if match.group(3) in kept:
            used.add(match.group(3))
            return match.group(1) + match.group(3) + match.group(5)
        return match.group(0)

    return INSTANCE.sub(rename, text), sorted(used)


def input_ports(text):
    ports = set()
    for line in text.splitlines():
        match = re.match(r"^\s*input\s+(?:wire\s+)?(?:\[[^\]]*\]\s*)?([^;]+);", line)
        if match:
            ports.update(name.strip().lstrip("\\") for name in match.group(1).split(","))
    return ports


class Chain:
    def __init__(self, args):
        self.args = args
        self.out = Path(args.out).resolve()
        self.start = time.monotonic()
        self.rows = []

    def left(self):
        return int(self.args.wall - (time.monotonic() - self.start))

    def reference(self, folder, top, boxes):
        command = [self.args.gatesyn, "ref", "--top", top, "--threads", str(self.args.threads)]
        for box in boxes:
            command += ["--blackbox", box]
        command += ["--findings", str(folder / "in" / "findings.txt"),
                    "-o", str(folder / "in" / "ref.v")]
        for file_list in self.args.file_list:
            command += ["-F", file_list]
        with open(folder / "ref.log", "w") as log:
            return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode

    def job(self, folder, golden, candidate, top, clocks, resets, words, hints):
        """A job against the RTL (words) runs from the reset with free
        registers. Two netlists of one synthesis keep their registers, so they
        are compared register by register from the first frame."""
        lines = [
            "input_paths:",
            f"  - {quoted(golden)}",
            f"  - {quoted(candidate)}",
            f"verilog_design1_top: '{top}'",
            f"verilog_design2_top: '{top}'",
            f"liberty_files: {quoted(self.args.lib)}",
        ]
        if words:
            lines += ["mode: replace", "golden_x: free", "coarse_cells: true"]
        else:
            lines += ["registers: paired", "coarse_cells: false"]
        lines += [f"clock: {quoted(clocks)}", "control_rule: off"]
        if words and resets:
            lines.append("reset: {" + ", ".join(f"{name}: 0" for name in resets) + "}")
            lines.append(f"reset_cycles: {self.args.reset_cycles}")
        if words:
            lines.append(f"unset_registers: {self.args.unset_registers}")
        lines.append(f"ignored_cells: {quoted(self.args.ignore)}")
        if hints:
            lines.append("hints: ['in/stages']")
        lines += [
            f"threads: {self.args.threads}",
            f"budget_wall_s: {max(self.left(), 1)}",
            "report_json: report.json",
            "log_file: eqcheck.full.log",
        ]
        (folder / "job.yaml").write_text("\n".join(lines) + "\n")

    def run(self, name, prepare):
        folder = self.out / name
        shutil.rmtree(folder, ignore_errors=True)
        (folder / "in").mkdir(parents=True)
        begin = time.monotonic()
        if self.left() <= 0:
            status, note = 2, "wall budget spent before the proof started"
        elif not prepare(folder):
            status, note = 4, "reference or inputs not written"
        else:
            with open(folder / "eqcheck.log", "w") as log:
                status = subprocess.run([self.args.eqcheck, "--config", "job.yaml"],
                                        cwd=folder, stdout=log,
                                        stderr=subprocess.STDOUT).returncode
            lines = (folder / "eqcheck.log").read_text().splitlines()
            note = lines[-1] if lines else "no output"
        seconds = time.monotonic() - begin
        self.rows.append((name, status, seconds))
        print(f"{name:16} exit {status}  {seconds:7.0f} s  {note}", flush=True)
        return status

    # Proofs

    def whole(self):
        args = self.args

        def prepare(folder):
            shutil.copy(args.routed, folder / "in" / "net.v")
            shutil.copytree(args.stages, folder / "in" / "stages")
            if self.reference(folder, args.top, args.blackbox) != 0:
                return False
            self.job(folder, ["in/ref.v", "in/ref.v.boxes"], ["in/net.v", "in/ref.v.boxes"],
                     args.top, args.clock, args.reset, True, True)
            return True

        self.run(args.top, prepare)

    def layout(self):
        args = self.args

        def prepare(folder):
            shutil.copy(args.netlist, folder / "in" / "synth.v")
            shutil.copy(args.routed, folder / "in" / "net.v")
            self.job(folder, ["in/synth.v"], ["in/net.v"], args.top, args.clock, args.reset,
                     False, False)
            return True

        self.run("layout", prepare)

    def piece(self, name, module, text, kept):
        """The RTL of one kept module, or of the top, against its module of the
        synthesized netlist, with the kept modules below it as black boxes."""
        args = self.args
        base = base_name(module)
        text, below = boxed(text, kept)
        text = re.sub(r"^module\s+\S+\s*\(", f"module {base}(", text, count=1)
        ports = input_ports(text)
        clocks = [clock for clock in args.clock if clock in ports]
        resets = [reset for reset in args.reset if reset in ports]

        def prepare(folder):
            (folder / "in" / "net.v").write_text(text + "\n")
            if self.reference(folder, base, args.blackbox + below) != 0:
                return False
            self.job(folder, ["in/ref.v", "in/ref.v.boxes"], ["in/net.v", "in/ref.v.boxes"],
                     base, clocks, resets, True, False)
            return True

        self.run(name, prepare)

    def report(self, complete):
        failed = [row for row in self.rows if row[1] != 0]
        status = failed[0][1] if failed else 0
        if not complete:
            print(f"{len(self.rows) - len(failed)} of {len(self.rows)} proofs passed, "
                  f"a partial run")
            return status
        with open(self.out / "results.txt", "w") as results:
            for name, status, seconds in self.rows:
                results.write(f"proof {name} exit {status} seconds {seconds:.0f}\n")
        total = time.monotonic() - self.start
        (self.out / "eq.time").write_text(f"{total:.0f}\n")
        (self.out / "exit_status").write_text(f"{status}\n")
        print(f"{len(self.rows) - len(failed)} of {len(self.rows)} proofs passed "
              f"in {total:.0f} s, equivalence exit {status}")
        return status


def main():
    parser = argparse.ArgumentParser(description="Equivalence proofs of a routed block")
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", action="append", required=True)
    parser.add_argument("--routed", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--netlist", help="synthesized netlist with the units kept")
    parser.add_argument("--units", nargs="*", default=[])
    parser.add_argument("--clock", nargs="+", required=True)
    parser.add_argument("--reset", nargs="*", default=[])
    parser.add_argument("--blackbox", nargs="*", default=[])
    parser.add_argument("--lib", nargs="+", required=True)
    parser.add_argument("--ignore", nargs="*", default=[])
    parser.add_argument("--reset-cycles", type=int, default=4)
    parser.add_argument("--unset-registers", default="fixed")
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--wall", type=int, default=3600)
    parser.add_argument("--only", nargs="*", default=[],
                        help="run these proofs alone; no block result is written")
    parser.add_argument("--gatesyn", default="gatesyn")
    parser.add_argument("--eqcheck", default="eqcheck")
    args = parser.parse_args()
    for path in (args.routed, args.stages, args.netlist):
        if path and not Path(path).exists():
            print(f"equiv.py: missing {path}")
            return 5
    if args.units and not args.netlist:
        print("equiv.py: --units needs --netlist")
        return 5
    args.file_list = [str(Path(path).resolve()) for path in args.file_list]
    args.routed = str(Path(args.routed).resolve())
    args.stages = str(Path(args.stages).resolve())

    chain = Chain(args)
    chain.out.mkdir(parents=True, exist_ok=True)
    for name in ("results.txt", "exit_status", "eq.time"):
        (chain.out / name).unlink(missing_ok=True)
    proofs = []
    if args.units:
        found = modules(Path(args.netlist).read_text())
        kept = set(args.units)
        stray = [module for module in found if module != args.top and base_name(module) not in kept]
        missing = kept - {base_name(module) for module in found}
        if stray or missing or args.top not in found:
            print(f"equiv.py: modules not proved: {' '.join(stray) or 'none'}, "
                  f"units not found: {' '.join(sorted(missing)) or 'none'}")
            return 4
        proofs.append(("layout", chain.layout))
        order = [args.top] + args.units
        for module in sorted(found, key=lambda module: order.index(base_name(module))):
            name = "top" if module == args.top else module.replace("$", "-")
            proofs.append((name, lambda n=name, m=module, t=found[module]: chain.piece(n, m, t, kept)))
    else:
        proofs.append((args.top, chain.whole))
    for name, prove in proofs:
        if not args.only or name in args.only:
            prove()
    return chain.report(complete=not args.only)


if __name__ == "__main__":
    sys.exit(main())
