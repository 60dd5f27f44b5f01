// =============================================================================
// snd_dma_pkg.sv
// Upstream DMA bridge internal widths and records
// =============================================================================

package snd_dma_pkg;
  import snd_pkg::*;

  // ===========================================================================
  // Posted path
  // ===========================================================================
  localparam int POST_RING = 32;
  localparam int POST_IDX_W = 5;
  localparam int POST_PTR_W = POST_IDX_W + 1;
  localparam int WR_DW_W = 7;
  localparam int WR_BEAT_W = 4;
  localparam int LANE_W = 3;
  localparam int MEM_LINE_W = MEM_ADDR_W - 5;
  localparam int WORDER_DEPTH = 4;
  localparam int WSKID_DEPTH = 3;
  localparam int OUTSTANDING_W = 6;

  typedef enum logic [1:0] {
    POST_DISCARD = 2'd0,
    POST_WRITE   = 2'd1,
    POST_MSI     = 2'd2,
    POST_INTX    = 2'd3
  } post_kind_e;

  // One MemWr burst, AW fields plus what the W path needs
  typedef struct packed {
    logic [MEM_LINE_W-1:0] line;
    logic [LANE_W-1:0]     lane;
    logic [WR_BEAT_W-1:0]  beats_m1;
    logic [WR_DW_W-1:0]    dws;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    logic [PRX_HALF_W-1:0] base;
    logic [POST_IDX_W-1:0] entry;
  } wr_cmd_t;

  typedef struct packed {
    logic [PORT_W-1:0] port;
    wr_cmd_t           cmd;
  } worder_t;

  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [MEM_DATA_W-1:0] data;
    logic [MEM_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  // ===========================================================================
  // Read path
  // ===========================================================================
  localparam int DW_ADDR_W = MEM_ADDR_W - 2;
  localparam int SLOT_W = 4;
  localparam int SLOT_LINE_W = 4;
  localparam int STAGE_LINE_W = 9;
  localparam int REGION_DW_W = 7;
  localparam int RD_LEN_W = 11;
  localparam int BC_W = 13;
  localparam int CPL_DW_W = 7;
  localparam int CPL_BEATS = 24;
  localparam int CPL_BEAT_CNT_W = $clog2(CPL_BEATS + 1);
  localparam int CPL_HDRS = 4;
  localparam int CPL_HDR_CNT_W = 3;
  localparam int AR_LEN_W = 4;

  // Device read as kept in the read ring
  typedef struct packed {
    logic [31:0]          dw0;
    logic [31:0]          dw1;
    logic [DW_ADDR_W-1:0] addr;
    logic [RD_LEN_W-1:0]  dws;
    logic [BC_W-1:0]      byte_count;
    logic [6:0]           lower;
    logic                 unsup;
    logic                 zero;
    logic                 mem;
    logic                 locked;
    logic                 wide;
    logic [SEQ_W-1:0]     stamp;
  } rd_entry_t;

  // One completion handed to the beat engine
  typedef struct packed {
    logic [TLP_HDR_W-1:0] hdr;
    logic                 data;
    logic                 zero;
    logic [7:0]           start;
    logic [CPL_DW_W-1:0]  dws;
    logic [SLOT_W-1:0]    slot;
    logic [1:0]           frees;
    logic                 last;
  } cpl_cmd_t;

  typedef struct packed {
    logic [TLP_DATA_W-1:0] data;
    logic [TLP_KEEP_W-1:0] keep;
    logic                  sop;
    logic                  eop;
    logic                  last;
  } cbeat_t;

endpackage
