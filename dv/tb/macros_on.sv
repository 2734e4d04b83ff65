// Selects the macro build of the RAM wrappers for the files that follow
`define HSW_ASAP7_MACROS
