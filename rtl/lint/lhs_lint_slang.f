// =============================================================================
// lhs_lint_slang.f
// Lint waivers for slang
// =============================================================================

// No warning is waived. Each waiver added here names its warning option on
// its own line, below a comment that gives the reason.
