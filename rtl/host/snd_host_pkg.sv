// =============================================================================
// snd_host_pkg.sv
// Host bridge internal types and header builders
// =============================================================================

package snd_host_pkg;
  import snd_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int LOCAL_DEPTH = 4;
  localparam int LOCAL_IDX_W = 2;
  localparam int WCMD_DEPTH = 4;
  localparam int WSTAGE_LINES = 32;
  localparam int WSTAGE_W = 5;
  localparam int WDESC_DEPTH = 8;
  localparam int TLP_DW_W = 7;
  localparam int OWED_W = 9;
  localparam int BURST_OFF_W = 13;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  // ===========================================================================
  // Codes
  // ===========================================================================
  // R beat contents
  typedef enum logic [1:0] {
    RK_DATA   = 2'd0,
    RK_ONES   = 2'd1,
    RK_SLVERR = 2'd2,
    RK_DECERR = 2'd3
  } rkind_e;

  // Completion outcome kept per ring line and per write entry
  typedef enum logic [1:0] {
    ST_OK  = 2'd0,
    ST_UR  = 2'd1,
    ST_ERR = 2'd2,
    ST_CRS = 2'd3
  } cst_e;

  typedef enum logic [1:0] {
    NP_MRD   = 2'd0,
    NP_CFGRD = 2'd1,
    NP_CFGWR = 2'd2
  } np_kind_e;

  typedef enum logic [1:0] {
    WD_MEM  = 2'd0,
    WD_CFG  = 2'd1,
    WD_DONE = 2'd2
  } wdesc_kind_e;

  // ===========================================================================
  // Structures
  // ===========================================================================
  // Address decode result
  typedef struct packed {
    logic        local_ans;
    logic        port;
    logic        is_cfg;
    logic        type1;
    logic [63:0] addr;
    rkind_e      local_kind;
  } dec_t;

  // Non-posted request with its tracker allocation fields
  typedef struct packed {
    np_kind_e               kind;
    logic                   type1;
    logic [61:0]            dw_addr;
    logic [9:0]             len;
    logic [3:0]             fbe;
    logic [3:0]             lbe;
    logic [31:0]            data;
    logic [RT_IDX_W-1:0]    entry;
    logic [RING_LINE_W-1:0] line;
    logic [MRD_BYTES_W-1:0] bytes;
    logic [6:0]             lower;
    logic                   vid;
  } np_req_t;

  // R beat offered by a source
  typedef struct packed {
    logic [HOST_ID_W-1:0] id;
    logic                 last;
    logic                 short_burst;
    rkind_e               kind;
    logic                 half;
    logic                 cfg;
  } rbeat_t;

  // Write command from AW decode to the W path
  typedef struct packed {
    logic                local_ans;
    logic                port;
    logic                is_cfg;
    logic [WQ_IDX_W-1:0] idx;
    logic [63:0]         addr;
    logic [2:0]          size;
  } wcmd_t;

  // One quadword of a write burst, strobes merged
  typedef struct packed {
    logic                is_cfg;
    logic                port;
    logic [WQ_IDX_W-1:0] idx;
    logic                last;
    logic [60:0]         qw_addr;
    logic [7:0]          be;
    logic [63:0]         data;
  } wqw_t;

  // Staging descriptor, a CfgWr carries its DW in dw_addr[31:0]
  typedef struct packed {
    wdesc_kind_e         kind;
    logic                port;
    logic [WQ_IDX_W-1:0] idx;
    logic                last;
    logic [WSTAGE_W-1:0] line;
    logic [4:0]          nlines;
    logic [TLP_DW_W-1:0] len;
    logic [3:0]          fbe;
    logic [3:0]          lbe;
    logic [61:0]         dw_addr;
  } wdesc_t;

  // ===========================================================================
  // Header builders
  // ===========================================================================
  function automatic logic [TLP_HDR_W-1:0] mem_hdr(
      input logic write, input logic [61:0] dw_addr, input logic [9:0] len, input logic [15:0] req_id,
      input logic [7:0] tag, input logic [3:0] fbe, input logic [3:0] lbe);
    logic [TLP_HDR_W-1:0] hdr;
    logic                 wide;
    wide = (dw_addr[61:30] != 32'd0);
    hdr  = '0;
    if (write) begin
      hdr[DW0+24+:8] = wide ? FT_MWR64 : FT_MWR32;
    end else begin
      hdr[DW0+24+:8] = wide ? FT_MRD64 : FT_MRD32;
    end
    hdr[DW0+:10]    = len;
    hdr[DW1+16+:16] = req_id;
    hdr[DW1+8+:8]   = tag;
    hdr[DW1+4+:4]   = lbe;
    hdr[DW1+:4]     = fbe;
    if (wide) begin
      hdr[DW2+:32] = dw_addr[61:30];
      hdr[DW3+:32] = {dw_addr[29:0], 2'b00};
    end else begin
      hdr[DW2+:32] = {dw_addr[29:0], 2'b00};
    end
    return hdr;
  endfunction

  // ECAM address bits 27:2 give bus, device, function and register
  function automatic logic [TLP_HDR_W-1:0] cfg_hdr(input logic write, input logic type1,
                                                   input logic [27:2] ecam, input logic [15:0] req_id,
                                                   input logic [7:0] tag, input logic [3:0] fbe);
    logic [TLP_HDR_W-1:0] hdr;
    hdr = '0;
    case ({
      write, type1
    })
      2'b00:   hdr[DW0+24+:8] = FT_CFGRD0;
      2'b01:   hdr[DW0+24+:8] = FT_CFGRD1;
      2'b10:   hdr[DW0+24+:8] = FT_CFGWR0;
      default: hdr[DW0+24+:8] = FT_CFGWR1;
    endcase
    hdr[DW0+:10]    = 10'd1;
    hdr[DW1+16+:16] = req_id;
    hdr[DW1+8+:8]   = tag;
    hdr[DW1+:4]     = fbe;
    hdr[DW2+:32]    = {ecam[27:12], 4'd0, ecam[11:2], 2'b00};
    return hdr;
  endfunction

  // Byte lanes of one beat inside its 8-byte container
  function automatic logic [7:0] beat_lanes(input logic [2:0] addr, input logic [2:0] size);
    logic [3:0] bytes;
    logic [2:0] aligned;
    logic [3:0] stop;
    bytes   = 4'd1 << size;
    aligned = addr & ~3'(bytes - 4'd1);
    stop    = {1'b0, aligned} + bytes;
    return 8'((9'd1 << stop) - 9'd1) & (8'hFF << addr);
  endfunction

endpackage
