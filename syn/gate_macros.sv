// Macro models for a unit's netlist placed among RTL whose RAM wrappers keep their plain form
`define MLY_ASAP7_MACROS
`include "macro_models.sv"
`undef MLY_ASAP7_MACROS
