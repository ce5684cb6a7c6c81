// ============================================================================
// slang.f
// slang lint waivers, one reason per line
// ============================================================================
