// warnings beyond the default set
-Wextra

// a cast to the width of a parameterized field is needed for other parameter values
-Wno-useless-cast
