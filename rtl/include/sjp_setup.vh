// Working vectors and conversion list of a key load. Include after
// sjp_params.vh.

// Setup vectors. A vector is reused only once its last reader has landed:
// the test value goes into R2's vector, p - qinv into R2p's and 2^(S/2)
// into R2q's.
localparam integer SETUP_N_ID = VEC_SETUP_BASE;
localparam integer SETUP_R2_ID = VEC_SETUP_BASE + 1;
localparam integer SETUP_NINV_ID = VEC_SETUP_BASE + 2;
localparam integer SETUP_QINV_ID = VEC_SETUP_BASE + 3;
localparam integer SETUP_ENTER_ID = VEC_SETUP_BASE + 4;
localparam integer SETUP_LEAVE_ID = VEC_SETUP_BASE + 5;
localparam integer SETUP_P_ID = VEC_SETUP_BASE + 6;
localparam integer SETUP_Q_ID = VEC_SETUP_BASE + 7;
localparam integer SETUP_PINV_ID = VEC_SETUP_BASE + 8;
localparam integer SETUP_QINVERSE_ID = VEC_SETUP_BASE + 9;
localparam integer SETUP_R2P_ID = VEC_SETUP_BASE + 10;
localparam integer SETUP_R2Q_ID = VEC_SETUP_BASE + 11;
localparam [VEC_W-1:0] VEC_N = SETUP_N_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_R2 = SETUP_R2_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_TEST = SETUP_R2_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_NINV = SETUP_NINV_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_QINV = SETUP_QINV_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_ENTER = SETUP_ENTER_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_LEAVE = SETUP_LEAVE_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_P = SETUP_P_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_Q = SETUP_Q_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_PINV = SETUP_PINV_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_QINVERSE = SETUP_QINVERSE_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_R2P = SETUP_R2P_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_DIFFERENCE = SETUP_R2P_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_R2Q = SETUP_R2Q_ID[VEC_W-1:0];
localparam [VEC_W-1:0] VEC_T = SETUP_R2Q_ID[VEC_W-1:0];

// conversion list entries
localparam ENTRIES = 8;
localparam [2:0] ENTRY_N = 3'd0;
localparam [2:0] ENTRY_P = 3'd1;
localparam [2:0] ENTRY_Q = 3'd2;
localparam [2:0] ENTRY_R2 = 3'd3;
localparam [2:0] ENTRY_R2P = 3'd4;
localparam [2:0] ENTRY_R2Q = 3'd5;
localparam [2:0] ENTRY_QINV = 3'd6;
localparam [2:0] ENTRY_T = 3'd7;
