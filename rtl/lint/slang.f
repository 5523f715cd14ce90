// =============================================================================
// slang.f : slang lint options for shipped RTL
// =============================================================================

-Wextra
-Wunassigned-variable
-Werror

// The conversion group (-Wconversion) is left off. Verilator -Wall already
// fails on width changes, and slang also flags sized casts of int constants.
