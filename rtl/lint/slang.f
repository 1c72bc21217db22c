// ============================================================================
// slang.f : slang waivers for the shipped RTL and checkers
// ============================================================================
// Each waiver is a -Wno-<name> line below a comment that gives its reason.
