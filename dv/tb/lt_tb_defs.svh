// Testbench build configuration

`ifndef LT_TB_DEFS_SVH
`define LT_TB_DEFS_SVH

`ifndef LT_NUM_CORES
`define LT_NUM_CORES 4
`endif
`ifndef LT_NUM_WAYS
`define LT_NUM_WAYS 16
`endif
`ifndef LT_NUM_BANKS
`define LT_NUM_BANKS 4
`endif
`ifndef LT_SETS_PER_BANK
`define LT_SETS_PER_BANK 512
`endif
`ifndef LT_MSHRS_PER_BANK
`define LT_MSHRS_PER_BANK 12
`endif
`ifndef LT_PA_WIDTH
`define LT_PA_WIDTH 44
`endif

`endif
