`define MPF_SMALL
`include "mpf_defs.vh"

// narrow lines and data, the read table and owner counts stay as built
`undef MPF_PA_LINE_W
`define MPF_PA_LINE_W 3
`undef MPF_VA_LINE_W
`define MPF_VA_LINE_W 3
`undef MPF_WORD_W
`define MPF_WORD_W 2
`undef MPF_LINE_W
`define MPF_LINE_W 16
`undef MPF_PF_ID_W
`define MPF_PF_ID_W 2
