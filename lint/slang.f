// Options of the slang lint run: -Wextra with warnings as errors, minus the waivers below.
-Wextra
-Werror
// useless-cast: a width cast such as CNT_W'(x) in parameterized code is needed for some
// parameter values and redundant for others; slang flags it where the widths happen to match.
-Wno-useless-cast
