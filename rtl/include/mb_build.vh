// Build sizes, selected by the BUILD parameter of the including module.

// BUILD SELECT
localparam integer MB_BUILD_LARGE = 0;
localparam integer MB_BUILD_SMALL = 1;

// SIZES
localparam integer MB_NDOM    = (BUILD == MB_BUILD_SMALL) ? 1 : 4;
localparam integer MB_NCHAIN  = (BUILD == MB_BUILD_SMALL) ? 16 : 64;
localparam integer MB_NMEM    = 4 * ((BUILD == MB_BUILD_SMALL) ? 1 : 4);
localparam integer MB_NGRP    = (BUILD == MB_BUILD_SMALL) ? 1 : 4;
localparam integer MB_NRAIL   = (BUILD == MB_BUILD_SMALL) ? 4 : 8;
localparam integer MB_NCLK    = (BUILD == MB_BUILD_SMALL) ? 2 : 4;
localparam integer MB_HAS_RTS = (BUILD == MB_BUILD_SMALL) ? 0 : 1;
localparam integer MB_HAS_TRANSP = MB_HAS_RTS;

// MEMORY GEOMETRY
localparam integer MB_MEM_AW  = 12;  // 4 K words
localparam integer MB_MEM_DW  = 64;
localparam integer MB_MEM_CW  = 3;   // column address bits
