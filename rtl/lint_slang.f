// slang lint waivers, each under its reason

// Width casts are written for every parameter set, and in some builds a cast
// already has the width of its operand.
-Wno-useless-cast

// A unique case with a default arm still checks that no two items overlap,
// and the default gives every other value its result.
-Wno-case-redundant-default
