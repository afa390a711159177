// slang options for every lint top
-Wextra
-Werror

// A width cast that matches at one parameter set is needed at another, and
// every parameterized unit has such casts.
-Wno-useless-cast
