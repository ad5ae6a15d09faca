// ============================================================================
// lint/slang.f : slang warning waivers, each with its reason
// ============================================================================

// Every warning of slang -Wextra is an error in make lint. A warning that must
// stay is waived here by name (-Wno-<name>) or by file
// (--suppress-warnings <file>), with a comment above the line that gives the
// reason, as lint/verilator.vlt does for Verilator. No waiver is needed at
// present.
