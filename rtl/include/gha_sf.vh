// Snoop filter pipeline constants
`ifndef GHA_SF_VH
`define GHA_SF_VH

// stages S2 to S5 hold the set interlock
`define GHA_SF_LOCK_STAGES 4

`endif
