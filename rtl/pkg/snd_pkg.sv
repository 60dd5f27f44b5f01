// =============================================================================
// snd_pkg.sv
// Shared widths, TLP fields, modes and error codes
// =============================================================================

package snd_pkg;

  // ===========================================================================
  // Block sizes
  // ===========================================================================
  localparam int NUM_PORTS = 2;
  localparam int PORT_W = 1;

  localparam int HOST_ADDR_W = 40;
  localparam int HOST_DATA_W = 64;
  localparam int HOST_STRB_W = HOST_DATA_W / 8;
  localparam int HOST_ID_W = 6;
  localparam int AXI_LEN_W = 8;

  localparam int MEM_ADDR_W = 40;
  localparam int MEM_DATA_W = 256;
  localparam int MEM_STRB_W = MEM_DATA_W / 8;
  localparam int MEM_ID_W = 5;

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam int TLP_DATA_W = 128;
  localparam int TLP_HDR_W = 128;
  localparam int TLP_KEEP_W = TLP_DATA_W / 32;

  // Tags, read table and completion ring
  localparam int TAG_W = 5;
  localparam int NUM_TAG_VALUES = 32;
  localparam int TAGS_IN_FLIGHT = 16;
  localparam int RT_DEPTH = 16;
  localparam int RT_IDX_W = 4;
  localparam int WQ_DEPTH = 16;
  localparam int WQ_IDX_W = 4;
  localparam int RING_LINES = 256;
  localparam int RING_LINE_W = 8;
  localparam int RING_SPAN_W = 6;
  localparam int OWED_BEATS_MAX = 60;
  localparam int MRD_BYTES_W = 10;

  // Downstream queues
  localparam int PQ_DEPTH = 16;
  localparam int PQ_DATA_LINES = 64;
  localparam int NPQ_DEPTH = 16;

  // Upstream buffers
  localparam int PRX_HDRS = 16;
  localparam int PRX_HALVES = 128;
  localparam int PRX_HALF_W = 7;
  localparam int DRD_RING = 32;
  localparam int STAGE_SLOTS = 32;
  localparam int SLOTS_PER_PORT = 16;
  localparam int STAGE_LINES = 512;
  localparam int WRITES_MAX = 32;

  // Posted sequence numbers (fence stamps)
  localparam int SEQ_W = 8;

  // Flow control
  localparam int FC_HDR_W = 8;
  localparam int FC_DATA_W = 12;
  localparam logic [FC_HDR_W-1:0] ADV_PH = 8'd16;
  localparam logic [FC_DATA_W-1:0] ADV_PD = 12'd128;
  localparam logic [FC_HDR_W-1:0] ADV_NPH = 8'd32;
  localparam logic [FC_DATA_W-1:0] ADV_NPD = 12'd8;
  localparam logic [FC_HDR_W-1:0] ADV_CPLH = 8'd0;
  localparam logic [FC_DATA_W-1:0] ADV_CPLD = 12'd0;

  // Credit types, index into limit and infinite vectors
  typedef enum logic [2:0] {
    FC_PH   = 3'd0,
    FC_PD   = 3'd1,
    FC_NPH  = 3'd2,
    FC_NPD  = 3'd3,
    FC_CPLH = 3'd4,
    FC_CPLD = 3'd5
  } fc_type_e;
  localparam int FC_TYPES = 6;

  // Timebase
  localparam int TICK_CYCLES = 80;
  localparam int CTO_W = 16;
  localparam logic [CTO_W-1:0] CTO_MIN_US = 16'd50;
  localparam logic [CTO_W-1:0] CTO_MAX_US = 16'd50000;
  localparam int TICK_COUNT_W = 17;
  localparam int CRS_RETRY_W = 8;

  // ===========================================================================
  // TLP header fields
  // ===========================================================================
  // Header DW0 sits in bits 31:0 of the sideband, numbered as in the PCIe
  // header figures, so byte 0 of DW0 (Fmt and Type) is bits 31:24.
  localparam int DW0 = 0;
  localparam int DW1 = 32;
  localparam int DW2 = 64;
  localparam int DW3 = 96;

  typedef logic [7:0] fmt_type_t;

  localparam fmt_type_t FT_MRD32 = 8'h00;
  localparam fmt_type_t FT_MRD64 = 8'h20;
  localparam fmt_type_t FT_MRDLK32 = 8'h01;
  localparam fmt_type_t FT_MRDLK64 = 8'h21;
  localparam fmt_type_t FT_MWR32 = 8'h40;
  localparam fmt_type_t FT_MWR64 = 8'h60;
  localparam fmt_type_t FT_IORD = 8'h02;
  localparam fmt_type_t FT_IOWR = 8'h42;
  localparam fmt_type_t FT_CFGRD0 = 8'h04;
  localparam fmt_type_t FT_CFGWR0 = 8'h44;
  localparam fmt_type_t FT_CFGRD1 = 8'h05;
  localparam fmt_type_t FT_CFGWR1 = 8'h45;
  localparam fmt_type_t FT_CPL = 8'h0A;
  localparam fmt_type_t FT_CPLD = 8'h4A;
  localparam fmt_type_t FT_CPLLK = 8'h0B;
  localparam fmt_type_t FT_CPLDLK = 8'h4B;
  localparam fmt_type_t FT_FETCHADD32 = 8'h4C;
  localparam fmt_type_t FT_FETCHADD64 = 8'h6C;
  localparam fmt_type_t FT_SWAP32 = 8'h4D;
  localparam fmt_type_t FT_SWAP64 = 8'h6D;
  localparam fmt_type_t FT_CAS32 = 8'h4E;
  localparam fmt_type_t FT_CAS64 = 8'h6E;
  // Messages are 8'b0011_0rrr (no data) and 8'b0111_0rrr (with data)
  localparam logic [4:0] MSG_TYPE_HI = 5'b10000;

  // Completion status
  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA = 3'b100;

  // Message codes
  localparam logic [7:0] MSG_ASSERT_INTA = 8'h20;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  // Field accessors on a 128-bit header
  function automatic fmt_type_t hdr_fmt_type(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+24+:8];
  endfunction

  function automatic logic hdr_has_data(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+30];
  endfunction

  function automatic logic hdr_is_4dw(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+29];
  endfunction

  function automatic logic [9:0] hdr_length(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+:10];
  endfunction

  function automatic logic hdr_td(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+15];
  endfunction

  function automatic logic hdr_ep(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+14];
  endfunction

  // Attr[2] is IDO, Attr[1] is RO, Attr[0] is no-snoop
  function automatic logic hdr_ro(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+13];
  endfunction

  function automatic logic hdr_ido(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW0+18];
  endfunction

  function automatic logic [15:0] hdr_req_id(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW1+16+:16];
  endfunction

  function automatic logic [3:0] hdr_last_be(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW1+4+:4];
  endfunction

  function automatic logic [3:0] hdr_first_be(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW1+:4];
  endfunction

  function automatic logic [7:0] hdr_msg_code(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW1+:8];
  endfunction

  function automatic logic [63:0] hdr_addr(input logic [TLP_HDR_W-1:0] hdr);
    if (hdr_is_4dw(hdr)) begin
      return {hdr[DW2+:32], hdr[DW3+2+:30], 2'b00};
    end
    return {32'd0, hdr[DW2+2+:30], 2'b00};
  endfunction

  // Completion header
  function automatic logic [2:0] hdr_cpl_status(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW1+13+:3];
  endfunction

  function automatic logic [11:0] hdr_cpl_byte_count(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW1+:12];
  endfunction

  function automatic logic [15:0] hdr_cpl_req_id(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW2+16+:16];
  endfunction

  function automatic logic [7:0] hdr_cpl_tag(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW2+8+:8];
  endfunction

  function automatic logic [6:0] hdr_cpl_lower_addr(input logic [TLP_HDR_W-1:0] hdr);
    return hdr[DW2+:7];
  endfunction

  // ===========================================================================
  // Run-time modes
  // ===========================================================================
  typedef enum logic [0:0] {
    MPS_128 = 1'b0,
    MPS_256 = 1'b1
  } mps_e;

  typedef enum logic [1:0] {
    MRRS_128 = 2'd0,
    MRRS_256 = 2'd1,
    MRRS_512 = 2'd2
  } mrrs_e;

  typedef enum logic [0:0] {
    RCB_64  = 1'b0,
    RCB_128 = 1'b1
  } rcb_e;

  typedef enum logic [1:0] {
    TRIG_ANY_UNCOR  = 2'd0,
    TRIG_FATAL_ONLY = 2'd1,
    TRIG_OFF        = 2'd2
  } trigger_e;

  localparam int NUM_WINDOWS = 2;

  typedef struct packed {
    logic        enable;
    logic [27:0] base;
    logic [27:0] limit;
    logic [51:0] offset;
  } window_t;

  typedef struct packed {
    window_t [NUM_WINDOWS-1:0] win;
    logic [7:0]                sec_bus;
    logic [7:0]                sub_bus;
    logic [15:0]               req_id;
    mps_e                      mps;
    mrrs_e                     mrrs;
    rcb_e                      rcb;
    logic                      ro_en;
    logic                      ido_en;
    logic                      crs_vis;
    logic [CRS_RETRY_W-1:0]    crs_retry;
    logic [CTO_W-1:0]          cto_us;
    trigger_e                  trigger;
    logic                      resp_ones;
  } port_cfg_t;

  typedef struct packed {
    logic        ecam_enable;
    logic [11:0] ecam_base;
    logic        db_enable;
    logic [27:0] db_base;
    logic [27:0] db_limit;
  } glb_cfg_t;

  // ===========================================================================
  // Error events
  // ===========================================================================
  typedef enum logic [3:0] {
    ERR_MALFORMED    = 4'd0,
    ERR_RX_OVERFLOW  = 4'd1,
    ERR_LINK_DOWN    = 4'd2,
    ERR_MSG_FATAL    = 4'd3,
    ERR_TX_STALL     = 4'd4,
    ERR_HOST_STALL   = 4'd5,
    ERR_POISON       = 4'd6,
    ERR_CPL_TIMEOUT  = 4'd7,
    ERR_UNEXP_CPL    = 4'd8,
    ERR_UNSUP_REQ    = 4'd9,
    ERR_CPL_ABORT    = 4'd10,
    ERR_MEM_WRITE    = 4'd11,
    ERR_MSG_NONFATAL = 4'd12,
    ERR_MSG_COR      = 4'd13
  } err_code_e;

  localparam int ERR_NUM = 14;
  typedef logic [ERR_NUM-1:0] err_vec_t;

  localparam err_vec_t ERR_FATAL_MASK = 14'b00_0000_0011_1111;
  localparam err_vec_t ERR_UNCOR_MASK = 14'b01_1111_1111_1111;
  // Errors logged with the header of their TLP
  localparam err_vec_t ERR_HDR_MASK = 14'b11_0111_0100_1011;

  // ===========================================================================
  // Unit-to-unit codes
  // ===========================================================================
  // Release status from the tracker to the host bridge
  typedef enum logic [2:0] {
    REL_OK      = 3'd0,
    REL_UR      = 3'd1,
    REL_CA      = 3'd2,
    REL_CRS     = 3'd3,
    REL_POISON  = 3'd4,
    REL_TIMEOUT = 3'd5
  } rel_status_e;

  // Port state reported by containment
  typedef enum logic [1:0] {
    PST_DOWN      = 2'd0,
    PST_NORMAL    = 2'd1,
    PST_CONTAINED = 2'd2,
    PST_DRAINING  = 2'd3
  } port_state_e;

  // Credit check with the modulo rule of the PCIe flow control
  function automatic logic fc_hdr_ok(input logic [FC_HDR_W-1:0] limit, input logic [FC_HDR_W-1:0] consumed,
                                     input logic [FC_HDR_W-1:0] needed);
    logic [FC_HDR_W-1:0] diff;
    diff = limit - consumed - needed;
    return diff <= (1 << (FC_HDR_W - 1));
  endfunction

  function automatic logic fc_data_ok(input logic [FC_DATA_W-1:0] limit, input logic [FC_DATA_W-1:0] consumed,
                                      input logic [FC_DATA_W-1:0] needed);
    logic [FC_DATA_W-1:0] diff;
    diff = limit - consumed - needed;
    return diff <= (1 << (FC_DATA_W - 1));
  endfunction

  // Modulo fence compare, true once retired has reached stamp
  function automatic logic seq_reached(input logic [SEQ_W-1:0] retired, input logic [SEQ_W-1:0] stamp);
    logic [SEQ_W-1:0] diff;
    diff = retired - stamp;
    return ~diff[SEQ_W-1];
  endfunction

endpackage
