// =============================================================================
// snd_rx_check_cov.sv
// Receive TLP type, verdict and buffer cover points
// =============================================================================

module snd_rx_check_cov
  import snd_pkg::*;
  import snd_rx_pkg::*;
#(
    parameter  int HDRS   = PRX_HDRS,
    parameter  int HALVES = PRX_HALVES,
    localparam int PH_W   = $clog2(HDRS) + 1,
    localparam int PD_W   = $clog2(HALVES) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 take,
    input logic                 sop,
    input logic [TLP_HDR_W-1:0] hdr,

    // Verdict at the last beat
    input logic last,
    input logic malformed,
    input logic length_bad,
    input logic over,
    input logic td,
    input logic write_pass,
    input logic request_pass,
    input logic abort,
    input logic poison_err,

    // Posted buffer
    input logic [PH_W-1:0] ph_used,
    input logic [PD_W-1:0] pd_used
);

  logic            start;
  fmt_type_t       rx_type;
  logic            is_msg;
  logic      [7:0] code;

  assign start   = take && sop;
  assign rx_type = hdr_fmt_type(hdr);
  assign is_msg  = (rx_type[7:3] == 5'b00110) || (rx_type[7:3] == 5'b01110);
  assign code    = hdr_msg_code(hdr);

  // ===========================================================================
  // TLP types received
  // ===========================================================================
  c_rx_mwr32 :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type == FT_MWR32);

  c_rx_mwr64 :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type == FT_MWR64);

  c_rx_mrd32 :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type == FT_MRD32);

  c_rx_mrd64 :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type == FT_MRD64);

  c_rx_mrdlk :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type inside {FT_MRDLK32, FT_MRDLK64});

  c_rx_io :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type inside {FT_IORD, FT_IOWR});

  c_rx_cfg :
  cover property (@(posedge clk) disable iff (!rst_n)
    start && rx_type inside {FT_CFGRD0, FT_CFGWR0, FT_CFGRD1, FT_CFGWR1});

  c_rx_atomic :
  cover property (@(posedge clk) disable iff (!rst_n)
    start && rx_type inside {FT_FETCHADD32, FT_FETCHADD64, FT_SWAP32, FT_SWAP64, FT_CAS32, FT_CAS64});

  c_rx_cpl :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type == FT_CPL);

  c_rx_cpld :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type == FT_CPLD);

  c_rx_cpl_locked :
  cover property (@(posedge clk) disable iff (!rst_n) start && rx_type inside {FT_CPLLK, FT_CPLDLK});

  c_rx_assert_intx :
  cover property (@(posedge clk) disable iff (!rst_n) start && is_msg && code[7:2] == 6'b001000);

  c_rx_deassert_intx :
  cover property (@(posedge clk) disable iff (!rst_n) start && is_msg && code[7:2] == 6'b001001);

  c_rx_err_cor :
  cover property (@(posedge clk) disable iff (!rst_n) start && is_msg && code == MSG_ERR_COR);

  c_rx_err_nonfatal :
  cover property (@(posedge clk) disable iff (!rst_n) start && is_msg && code == MSG_ERR_NONFATAL);

  c_rx_err_fatal :
  cover property (@(posedge clk) disable iff (!rst_n) start && is_msg && code == MSG_ERR_FATAL);

  c_rx_other_msg :
  cover property (@(posedge clk) disable iff (!rst_n)
    start && is_msg && !(code[7:3] == 5'b00100) && !(code inside {MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL}));

  c_rx_unknown_type :
  cover property (@(posedge clk) disable iff (!rst_n)
    start && !is_msg && !(rx_type inside {FT_MRD32, FT_MRD64, FT_MRDLK32, FT_MRDLK64, FT_MWR32, FT_MWR64,
                                          FT_IORD, FT_IOWR, FT_CFGRD0, FT_CFGWR0, FT_CFGRD1, FT_CFGWR1,
                                          FT_CPL, FT_CPLD, FT_CPLLK, FT_CPLDLK, FT_FETCHADD32,
                                          FT_FETCHADD64, FT_SWAP32, FT_SWAP64, FT_CAS32, FT_CAS64}));

  // ===========================================================================
  // Verdicts
  // ===========================================================================
  c_malformed_length :
  cover property (@(posedge clk) disable iff (!rst_n) last && length_bad);

  c_malformed_header :
  cover property (@(posedge clk) disable iff (!rst_n) last && malformed && !length_bad);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) last && over && !malformed);

  c_digest_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) last && td && !malformed);

  c_write_stored :
  cover property (@(posedge clk) disable iff (!rst_n) write_pass);

  c_request_passed :
  cover property (@(posedge clk) disable iff (!rst_n) request_pass);

  c_link_drop_inside_tlp :
  cover property (@(posedge clk) disable iff (!rst_n) abort);

  c_poison_reported :
  cover property (@(posedge clk) disable iff (!rst_n) poison_err);

  // ===========================================================================
  // Posted buffer
  // ===========================================================================
  c_post_headers_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(ph_used) == HDRS);

  c_post_data_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(pd_used) == HALVES);

endmodule

bind snd_rx_check snd_rx_check_cov #(
    .HDRS  (POST_HDRS),
    .HALVES(POST_HALVES)
) u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (take),
    .sop         (rx.sop),
    .hdr         (rx.hdr),
    .last        (last),
    .malformed   (malformed),
    .length_bad  (tlp_shape_bad || (total_dw != expected_dw)),
    .over        (tlp_over),
    .td          (hdr_td(tlp_hdr)),
    .write_pass  (write_pass),
    .request_pass(request_pass),
    .abort       (abort),
    .poison_err  (err_next[ERR_POISON]),
    .ph_used     (ph_used),
    .pd_used     (pd_used)
);
