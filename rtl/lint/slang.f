// slang options for make lint. Every waiver carries its reason on the line above.
-Werror
// Variables that nothing assigns and nets that nothing drives are errors
-Wunassigned-variable
-Wundriven-net
