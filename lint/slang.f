// ----------------------------------------------------------------------------
// slang.f : slang lint options for the shipped builds
// ----------------------------------------------------------------------------

// Warnings are errors, as in the Verilator lint.
-Wextra
-Werror

// Waivers

// Every unique case keeps a default arm so that an unknown selector still
// gives known outputs in simulation. The arm is intended.
-Wno-case-redundant-default
