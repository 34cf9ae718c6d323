// Murdo-COE reduce datapath timing

// cycles from a beat on mov_red_* to its result on red_out_*, every format
localparam MDO_RED_LATENCY = 8;
