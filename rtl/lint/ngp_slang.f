// Width casts in parameterized modules turn into same-type casts for some
// parameter values, where they are harmless but needed for the others.
-Wno-useless-cast
