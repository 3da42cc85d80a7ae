// slang waivers

// Casts to a parameterized width are kept in parameterized units, where the
// operand has that width only for some parameter values.
-Wno-useless-cast

// A unique case keeps its default arm so that every variable is assigned on
// every path; overlap between the items is still checked.
-Wno-case-redundant-default
