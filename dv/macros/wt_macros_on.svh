// Selects the macro branch of the RAM wrappers when read ahead of them.
`define WT_ASAP7_MACROS
