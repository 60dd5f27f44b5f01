// =============================================================================
// snd_containment_cov.sv
// Error, trigger mode and port state cover points
// =============================================================================

module snd_containment_cov
  import snd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input port_cfg_t   [NUM_PORTS-1:0] port_cfg,
    input err_vec_t    [NUM_PORTS-1:0] events,
    input port_state_e [NUM_PORTS-1:0] state,
    input logic        [NUM_PORTS-1:0] release_port,
    input logic        [NUM_PORTS-1:0] release_pending,
    input logic        [NUM_PORTS-1:0] log_valid,
    input logic        [NUM_PORTS-1:0] log_clear
);

  localparam int MODES = 3;
  localparam int STATES = 4;

  // ===========================================================================
  // Error class under trigger mode, either port
  // ===========================================================================
  logic [ERR_NUM-1:0][MODES-1:0] err_mode;

  always_comb begin
    err_mode = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int code = 0; code < ERR_NUM; code++) begin
        for (int mode = 0; mode < MODES; mode++) begin
          if (events[p][code] && (port_cfg[p].trigger == trigger_e'(mode))) begin
            err_mode[code][mode] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar code = 0; code < ERR_NUM; code++) begin : g_err
    for (genvar mode = 0; mode < MODES; mode++) begin : g_mode
      c_err_under_mode :
      cover property (@(posedge clk) disable iff (!rst_n) err_mode[code][mode]);
    end
  end

  // ===========================================================================
  // Port state transitions, either port
  // ===========================================================================
  port_state_e [NUM_PORTS-1:0]             state_q;
  logic        [   STATES-1:0][STATES-1:0] moved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {NUM_PORTS{PST_DOWN}};
    end else begin
      state_q <= state;
    end
  end

  always_comb begin
    moved = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (state_q[p] != state[p]) begin
        moved[state_q[p]][state[p]] = 1'b1;
      end
    end
  end

  c_down_to_normal :
  cover property (@(posedge clk) disable iff (!rst_n) moved[PST_DOWN][PST_NORMAL]);

  c_down_to_contained :
  cover property (@(posedge clk) disable iff (!rst_n) moved[PST_DOWN][PST_CONTAINED]);

  c_normal_to_contained :
  cover property (@(posedge clk) disable iff (!rst_n) moved[PST_NORMAL][PST_CONTAINED]);

  c_normal_to_draining :
  cover property (@(posedge clk) disable iff (!rst_n) moved[PST_NORMAL][PST_DRAINING]);

  c_contained_to_down :
  cover property (@(posedge clk) disable iff (!rst_n) moved[PST_CONTAINED][PST_DOWN]);

  c_draining_to_down :
  cover property (@(posedge clk) disable iff (!rst_n) moved[PST_DRAINING][PST_DOWN]);

  c_draining_to_contained :
  cover property (@(posedge clk) disable iff (!rst_n) moved[PST_DRAINING][PST_CONTAINED]);

  // ===========================================================================
  // Release and log
  // ===========================================================================
  c_release_remembered :
  cover property (@(posedge clk) disable iff (!rst_n) release_pending != '0);

  c_release_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
    (release_port[0] && state[0] != PST_CONTAINED) || (release_port[1] && state[1] != PST_CONTAINED));

  c_log_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) (log_valid & log_clear) != '0);

endmodule

bind snd_containment snd_containment_cov u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_cfg       (cfg.port),
    .events         (port_events),
    .state          (csr.state),
    .release_port   (csr.release_port),
    .release_pending(csr.release_pending),
    .log_valid      (csr.log_valid),
    .log_clear      (csr.log_clear)
);
