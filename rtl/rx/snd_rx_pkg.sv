// =============================================================================
// snd_rx_pkg.sv
// Receive checker classes and decoded header fields
// =============================================================================

package snd_rx_pkg;
  import snd_pkg::*;

  localparam int PAYLOAD_DW_W = 11;
  localparam int BEATS_W = 9;
  localparam int FUNC_W = 3;
  localparam int FUNCS = 8;

  // TLP classes a device can send
  typedef enum logic [2:0] {
    KIND_UNKNOWN    = 3'd0,
    KIND_WRITE      = 3'd1,
    KIND_INTX       = 3'd2,
    KIND_ERR_MSG    = 3'd3,
    KIND_MSG        = 3'd4,
    KIND_REQUEST    = 3'd5,
    KIND_COMPLETION = 3'd6
  } rx_kind_e;

  typedef struct packed {
    rx_kind_e                kind;
    logic                    hdr_bad;
    logic                    unsup;
    logic                    poison;
    logic                    posted_fc;
    logic                    np_fc;
    logic [PAYLOAD_DW_W-1:0] payload_dw;
    logic [FC_DATA_W-1:0]    data_credits;
    err_code_e               msg_err;
  } rx_decode_t;

endpackage
