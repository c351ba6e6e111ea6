// slang options for make lint, with every waiver and its reason

-Wextra
-Werror
--error-limit=0

// behavioural models of the SRAM macros stand in for hard macros and are not taped out
--suppress-warnings dv/macros
