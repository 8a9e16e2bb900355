// Data buffer proofs: two byte lanes in place of 32
`include "gha_defs.vh"
`undef GHA_DATA_W
`undef GHA_BE_W
`define GHA_DATA_W 16
`define GHA_BE_W 2
