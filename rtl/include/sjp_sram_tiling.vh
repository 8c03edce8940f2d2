// Tiling of a RAM wrapper over SG13G2 SRAM macros. The including wrapper sets
// DEPTH, WIDTH, ADDRESS_BITS, TILE_WIDTH and SMALLEST_TILE (256 or 64 words).

// A depth that is a multiple of 1,024 words takes 1,024-word tiles, any other
// the smallest tile that holds it, so the select mux stays short.
localparam TILE_DEPTH = (DEPTH % 1024 == 0) ? 1024 : (DEPTH > 256) ? 512 :
    (DEPTH > 64 || SMALLEST_TILE > 64) ? 256 : 64;
localparam TILE_ADDRESS_BITS = $clog2(TILE_DEPTH);
localparam TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
localparam PADDED_WIDTH = COLUMNS * TILE_WIDTH;
localparam SELECT_BITS = (TILES > 1) ? ADDRESS_BITS - TILE_ADDRESS_BITS : 1;
