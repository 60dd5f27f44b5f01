// =============================================================================
// snd_containment_chk.sv
// Containment gate, link hold-down and status assertions
// =============================================================================

module snd_containment_chk
  import snd_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input port_cfg_t   [NUM_PORTS-1:0]                port_cfg,
    input err_vec_t    [NUM_PORTS-1:0]                events,
    input port_state_e [NUM_PORTS-1:0]                state,
    input logic        [NUM_PORTS-1:0]                gate,
    input logic        [NUM_PORTS-1:0]                active,
    input logic        [NUM_PORTS-1:0]                flush,
    input logic        [NUM_PORTS-1:0]                link_up,
    input logic        [NUM_PORTS-1:0]                drained,
    input logic        [NUM_PORTS-1:0]                dl_up,
    input logic        [NUM_PORTS-1:0]                link_disable,
    input logic        [NUM_PORTS-1:0]                release_port,
    input logic        [NUM_PORTS-1:0]                release_pending,
    input err_vec_t    [NUM_PORTS-1:0]                err_status,
    input err_vec_t    [NUM_PORTS-1:0]                err_clear,
    input err_vec_t    [NUM_PORTS-1:0]                err_mask,
    input logic        [NUM_PORTS-1:0]                log_valid,
    input err_code_e   [NUM_PORTS-1:0]                log_code,
    input logic        [NUM_PORTS-1:0]                log_clear,
    input logic        [NUM_PORTS-1:0][TLP_HDR_W-1:0] log_hdr,
    input logic                                       irq_err
);

  logic     [NUM_PORTS-1:0] irq_port;
  err_vec_t [NUM_PORTS-1:0] mask;
  logic     [NUM_PORTS-1:0] trigger;
  logic     [NUM_PORTS-1:0] stay_normal;
  err_vec_t [NUM_PORTS-1:0] pending;
  logic     [NUM_PORTS-1:0] seen_low;
  logic     [NUM_PORTS-1:0] seen_drained;
  logic     [NUM_PORTS-1:0] seen_release;
  logic     [NUM_PORTS-1:0] was_normal;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_comb begin
      case (port_cfg[p].trigger)
        TRIG_ANY_UNCOR:  mask[p] = ERR_UNCOR_MASK;
        TRIG_FATAL_ONLY: mask[p] = ERR_FATAL_MASK;
        TRIG_OFF:        mask[p] = '0;
        default:         mask[p] = '0;
      endcase
    end

    assign trigger[p]     = (events[p] & mask[p]) != '0;
    assign irq_port[p]    = (pending[p] & ~err_mask[p]) != '0;

    // A port with link_disable low is NORMAL or DOWN, and either is NORMAL in
    // the next cycle exactly when dl_up is high and no trigger is seen
    assign stay_normal[p] = dl_up[p] && !link_disable[p] && !trigger[p];

    // Errors seen and not cleared
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[p] <= '0;
      end else begin
        pending[p] <= (pending[p] & ~err_clear[p]) | events[p];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        was_normal[p] <= 1'b0;
      end else begin
        was_normal[p] <= (state[p] == PST_NORMAL);
      end
    end

    // Hold-down conditions seen since link_disable last rose
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen_low[p]     <= 1'b0;
        seen_drained[p] <= 1'b0;
        seen_release[p] <= 1'b0;
      end else if (!link_disable[p]) begin
        seen_low[p]     <= !dl_up[p];
        seen_drained[p] <= 1'b0;
        seen_release[p] <= 1'b0;
      end else begin
        seen_low[p]     <= seen_low[p] || !dl_up[p];
        seen_drained[p] <= seen_drained[p] || drained[p];
        seen_release[p] <= (state[p] == PST_CONTAINED) && (seen_release[p] || release_port[p]);
      end
    end

`ifndef FORMAL
    // =========================================================================
    // Gate and flush
    // =========================================================================
    a_gate_after_trigger :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      trigger[p] |=> gate[p] && !active[p] && link_disable[p]
    );

    a_contain_state :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      trigger[p] && state[p] != PST_CONTAINED |=> state[p] == PST_CONTAINED && link_disable[p]
    );

    a_active_history :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> active[p] == $past(
        stay_normal[p]
    ) && gate[p] == !$past(
        stay_normal[p]
    ));

    a_flush_on_exit :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> flush[p] == $past(
        active[p] && !stay_normal[p]
    ));

    a_flush_on_leaving_normal :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      state[p] == PST_NORMAL ##1 state[p] != PST_NORMAL |-> flush[p]
    );

    a_flush_only_leaving :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      flush[p] |-> was_normal[p] && state[p] != PST_NORMAL
    );

    a_surprise_down :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      state[p] == PST_NORMAL && !dl_up[p] |=>
        state[p] != PST_NORMAL && flush[p] && err_status[p][ERR_LINK_DOWN]
    );

    // =========================================================================
    // Link hold-down
    // =========================================================================
    a_disable_after_reset :
    assert property (
      @(posedge clk)
      !rst_n |=> link_disable[p] && state[p] == PST_DOWN && gate[p] && !active[p] && !flush[p] &&
                 !link_up[p]
    );

    a_hold_until_low :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      link_disable[p] && !seen_low[p] && dl_up[p] |=> link_disable[p]
    );

    a_hold_until_drained :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      link_disable[p] && !seen_drained[p] && !drained[p] |=> link_disable[p]
    );

    a_hold_until_release :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      link_disable[p] && state[p] == PST_CONTAINED && !seen_release[p] && !release_port[p]
        |=> link_disable[p]
    );

    // link_disable falls in the cycle after the last condition is met
    a_hold_ends_when_met :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      link_disable[p] && !(trigger[p] && state[p] != PST_CONTAINED) &&
        (seen_low[p] || !dl_up[p]) && (seen_drained[p] || drained[p]) &&
        (state[p] != PST_CONTAINED || seen_release[p] || release_port[p])
        |=> !link_disable[p]
    );

    a_down_after_hold :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      link_disable[p] ##1 !link_disable[p] |-> state[p] == PST_DOWN
    );

    a_contained_until_hold_over :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      state[p] == PST_CONTAINED |=> state[p] == PST_CONTAINED || !link_disable[p]
    );

    a_normal_from_down :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      state[p] != PST_NORMAL && !(state[p] == PST_DOWN && !link_disable[p] && dl_up[p])
        |=> state[p] != PST_NORMAL
    );

    // dl_up already high when link_disable falls counts as a rise
    a_up_when_allowed :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      state[p] == PST_DOWN && !link_disable[p] && dl_up[p] && !trigger[p]
        |=> state[p] == PST_NORMAL && link_up[p]
    );

    a_normal_link :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      state[p] == PST_NORMAL |-> !link_disable[p] && link_up[p]
    );

    a_link_up_needs_dl_up :
    assert property (@(posedge clk) disable iff (!rst_n) link_up[p] |-> $past(dl_up[p]));

    a_release_pending_contained :
    assert property (@(posedge clk) disable iff (!rst_n) release_pending[p] |-> state[p] == PST_CONTAINED);

    // =========================================================================
    // Status and log
    // =========================================================================
    a_status_set :
    assert property (@(posedge clk) disable iff (!rst_n) events[p] != '0 |=> (err_status[p] & $past(
        events[p]
    )) == $past(
        events[p]
    ));

    a_status_w1c :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      (err_clear[p] & ~events[p]) != '0 |=> (err_status[p] & $past(
        err_clear[p] & ~events[p]
    )) == '0);

    a_status_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (err_status[p] & $past(
        err_status[p] & ~err_clear[p]
    )) == $past(
        err_status[p] & ~err_clear[p]
    ));

    a_log_code_has_header :
    assert property (@(posedge clk) disable iff (!rst_n) log_valid[p] |-> ERR_HDR_MASK[log_code[p]]);

    a_log_held :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      log_valid[p] && !log_clear[p] |=> log_valid[p] && $stable(
        log_hdr[p]
    ));
`endif
  end

`ifndef FORMAL
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_err == $past(irq_port != '0));
`endif

endmodule

bind snd_containment snd_containment_chk u_containment_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_cfg       (cfg.port),
    .events         (port_events),
    .state          (csr.state),
    .gate           (port_gate),
    .active         (port_active),
    .flush          (port_flush),
    .link_up        (csr.link_up),
    .drained        (port_drained),
    .dl_up          (dl_up),
    .link_disable   (link_disable),
    .release_port   (csr.release_port),
    .release_pending(csr.release_pending),
    .err_status     (csr.err_status),
    .err_clear      (csr.err_clear),
    .err_mask       (csr.err_mask),
    .log_valid      (csr.log_valid),
    .log_code       (csr.log_code),
    .log_clear      (csr.log_clear),
    .log_hdr        (csr.log_hdr),
    .irq_err        (irq_err)
);
