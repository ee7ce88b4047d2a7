// Extra warnings, each of which fails the lint
-Wextra
-Werror

// Unit tops are linted alone with their interface ports open
--allow-toplevel-iface-ports

// A width cast in parameterized code is useless only at some parameter values
-Wno-useless-cast
