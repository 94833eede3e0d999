// slang warning set and waivers for the RTL
-Wextra
-Werror

// Width casts such as CountW'(x) are written for every parameter value, and
// at some values the cast leaves the type unchanged
-Wno-useless-cast

// Unused and undriven signals are left to Verilator -Wall. It honours the
// unused_ prefix of deliberate sinks, which the slang -Wunused group flags.
