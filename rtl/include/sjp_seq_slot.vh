// Steps, operand routes and counter widths of a sequencer slot

localparam INDEX_W = 8;
localparam BOUND_W = $clog2(K_MAX + 2);

// steps
localparam STATE_W = 5;
localparam [STATE_W-1:0] S_IDLE = 5'd0;
localparam [STATE_W-1:0] S_HAZARD = 5'd1;
localparam [STATE_W-1:0] S_HL = 5'd2;
localparam [STATE_W-1:0] S_HR = 5'd3;
localparam [STATE_W-1:0] S_MU = 5'd4;
localparam [STATE_W-1:0] S_E1T = 5'd5;
localparam [STATE_W-1:0] S_E1M = 5'd6;
localparam [STATE_W-1:0] S_E1O = 5'd7;
localparam [STATE_W-1:0] S_XA = 5'd8;
localparam [STATE_W-1:0] S_XB = 5'd9;
localparam [STATE_W-1:0] S_E2T = 5'd10;
localparam [STATE_W-1:0] S_E2M = 5'd11;
localparam [STATE_W-1:0] S_E2O = 5'd12;
localparam [STATE_W-1:0] S_ZR = 5'd13;
localparam [STATE_W-1:0] S_ZQ = 5'd14;
localparam [STATE_W-1:0] S_ZT = 5'd15;
localparam [STATE_W-1:0] S_DRAIN = 5'd16;
localparam [STATE_W-1:0] S_H2L = 5'd17;
localparam [STATE_W-1:0] S_H2R = 5'd18;
localparam [STATE_W-1:0] S_VA = 5'd19;
localparam [STATE_W-1:0] S_VB = 5'd20;

// operand routing of step one
localparam [1:0] ROUTE_A_WRAM = 2'd0;
localparam [1:0] ROUTE_A_ONE = 2'd1;
localparam [1:0] ROUTE_B_WRAM = 2'd0;
localparam [1:0] ROUTE_B_BANK = 2'd1;
localparam [1:0] ROUTE_B_ONE = 2'd2;
