// =============================================================================
// snd_host_bridge_cov.sv
// Host read cap, ring, ID and local answer cover points
// =============================================================================

module snd_host_bridge_cov
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AR and AW registers
    input logic                   ar_valid,
    input logic                   ar_conflict,
    input logic                   ar_local,
    input logic                   ar_port,
    input logic   [AXI_LEN_W-1:0] ar_len,
    input logic                   ar_accept,
    input rkind_e                 ar_kind,
    input logic                   aw_valid,
    input logic                   aw_conflict,
    input logic                   aw_local,
    input logic                   aw_accept,
    input rkind_e                 aw_kind,

    // Per-port state
    input logic [NUM_PORTS-1:0]                rd_alloc_ready,
    input logic [NUM_PORTS-1:0]                ar_cap_ok,
    input logic [NUM_PORTS-1:0][   OWED_W-1:0] rd_owed,
    input logic [NUM_PORTS-1:0][RING_LINE_W:0] ring_used,
    input logic [NUM_PORTS-1:0]                wq_alloc_ready,
    input logic [NUM_PORTS-1:0]                rty_valid,
    input logic [NUM_PORTS-1:0]                flushing,
    input logic [NUM_PORTS-1:0]                w_held,
    input logic [NUM_PORTS-1:0]                stall
);

  // Most ring lines a port can hold, 256/2 + 1
  localparam int RING_USE_MAX = (1 << AXI_LEN_W) / 2 + 1;

  // ===========================================================================
  // Reads
  // ===========================================================================
  c_owed_cap_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_local && rd_alloc_ready[ar_port] && !ar_cap_ok[ar_port]);

  c_owed_cap_exact :
  cover property (@(posedge clk) disable iff (!rst_n)
    (int'(rd_owed[0]) == OWED_BEATS_MAX) || (int'(rd_owed[1]) == OWED_BEATS_MAX));

  c_long_burst_alone :
  cover property (@(posedge clk) disable iff (!rst_n)
    ar_accept && !ar_local && (int'(ar_len) + 1 > OWED_BEATS_MAX));

  c_read_table_full :
  cover property (@(posedge clk) disable iff (!rst_n) rd_alloc_ready != '1);

  // The AR cap keeps the ring from filling, so the point is its bound instead,
  // a burst of 256 beats of 8 bytes from an odd 8-byte address
  c_ring_use_max :
  cover property (@(posedge clk) disable iff (!rst_n)
    (int'(ring_used[0]) == RING_USE_MAX) || (int'(ring_used[1]) == RING_USE_MAX));

  c_crs_retry :
  cover property (@(posedge clk) disable iff (!rst_n) rty_valid != '0);

  c_flush_answers :
  cover property (@(posedge clk) disable iff (!rst_n) flushing != '0);

  // ===========================================================================
  // Writes
  // ===========================================================================
  c_write_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) wq_alloc_ready != '1);

  c_w_held :
  cover property (@(posedge clk) disable iff (!rst_n) w_held != '0);

  // ===========================================================================
  // IDs and local answers
  // ===========================================================================
  c_ar_id_elsewhere :
  cover property (@(posedge clk) disable iff (!rst_n) ar_valid && ar_conflict);

  c_aw_id_elsewhere :
  cover property (@(posedge clk) disable iff (!rst_n) aw_valid && aw_conflict);

  c_read_ones :
  cover property (@(posedge clk) disable iff (!rst_n) ar_accept && ar_local && ar_kind == RK_ONES);

  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) ar_accept && ar_local && ar_kind == RK_SLVERR);

  c_read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) ar_accept && ar_local && ar_kind == RK_DECERR);

  c_write_ones :
  cover property (@(posedge clk) disable iff (!rst_n) aw_accept && aw_local && aw_kind == RK_ONES);

  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) aw_accept && aw_local && aw_kind == RK_SLVERR);

  c_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) aw_accept && aw_local && aw_kind == RK_DECERR);

  c_host_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall != '0);

endmodule

bind snd_host_bridge snd_host_bridge_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .ar_valid(ar_valid_q),
    .ar_conflict(ar_conflict),
    .ar_local(ar_dec.local_ans),
    .ar_port(ar_dec.port),
    .ar_len(ar_len_q),
    .ar_accept(ar_accept),
    .ar_kind(ar_dec.local_kind),
    .aw_valid(aw_valid_q),
    .aw_conflict(aw_conflict),
    .aw_local(aw_dec.local_ans),
    .aw_accept(aw_accept),
    .aw_kind(aw_dec.local_kind),
    .rd_alloc_ready(rd_alloc_ready),
    .ar_cap_ok(ar_cap_ok),
    .rd_owed(rd_owed),
    .ring_used({
      g_port[1].u_rd.ring_alloc_q - g_port[1].u_rd.ring_free_q,
      g_port[0].u_rd.ring_alloc_q - g_port[0].u_rd.ring_free_q
    }),
    .wq_alloc_ready(wq_alloc_ready),
    .rty_valid(rty_valid),
    .flushing(flushing),
    .w_held(w_held),
    .stall(stall_q)
);
