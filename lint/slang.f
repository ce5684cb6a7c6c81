// =============================================================================
// slang.f
// Slang lint waivers, one reason per line
// =============================================================================
