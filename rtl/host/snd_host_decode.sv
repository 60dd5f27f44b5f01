// =============================================================================
// snd_host_decode.sv
// Held address request and its window and ECAM decode
// =============================================================================

module snd_host_decode
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input port_cfg_t [NUM_PORTS-1:0] port_cfg,
    input logic                      ecam_enable,
    input logic      [         11:0] ecam_base,

    input logic                   load,
    input logic [HOST_ADDR_W-1:0] axi_addr,
    input logic [  AXI_LEN_W-1:0] axi_len,
    input logic [            2:0] axi_size,
    input logic [            1:0] axi_burst,

    output logic [AXI_LEN_W-1:0] len_q,
    output logic [          2:0] size_q,
    output logic [         27:2] ecam_q,
    output dec_t                 dec
);

  localparam int HITS = NUM_PORTS * NUM_WINDOWS;

  logic [HOST_ADDR_W-1:0] addr_q;
  logic [            1:0] burst_q;
  logic [       HITS-1:0] win_hit;
  logic [  NUM_PORTS-1:0] cfg_route;
  logic                   ecam_hit;
  logic                   ecam_shape_ok;
  logic                   win_any;
  logic                   win_port;
  logic [           51:0] win_page;
  logic [           51:0] page_moved    [HITS];
  logic                   cfg_any;
  logic                   cfg_port;
  logic                   cfg_type1;
  logic [            7:0] bus;
  logic [            4:0] device;

  // Request register
  // Cleared in reset so that the decode outputs are known before the first
  // request arrives.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q  <= '0;
      len_q   <= '0;
      size_q  <= '0;
      burst_q <= '0;
    end else if (load) begin
      addr_q  <= axi_addr;
      len_q   <= axi_len;
      size_q  <= axi_size;
      burst_q <= axi_burst;
    end
  end

  assign ecam_q = addr_q[27:2];
  assign bus    = addr_q[27:20];
  assign device = addr_q[19:15];

  // Memory windows
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        win_hit[p*NUM_WINDOWS+w] = port_cfg[p].win[w].enable &&
                                   (addr_q[39:12] >= port_cfg[p].win[w].base) &&
                                   (addr_q[39:12] <= port_cfg[p].win[w].limit);
      end
    end
  end

  // Every window translates the page in parallel with its compare, so the
  // adder does not follow the compare and the priority select.
  always_comb begin
    for (int i = 0; i < HITS; i++) begin
      page_moved[i] = 52'(addr_q[39:12]) + port_cfg[i/NUM_WINDOWS].win[i%NUM_WINDOWS].offset;
    end
  end

  always_comb begin
    win_any  = 1'b0;
    win_port = 1'b0;
    win_page = '0;
    for (int i = HITS - 1; i >= 0; i--) begin
      if (win_hit[i]) begin
        win_any  = 1'b1;
        win_port = (i >= NUM_WINDOWS);
        win_page = page_moved[i];
      end
    end
  end

  // ECAM routing by bus number
  assign ecam_hit      = ecam_enable && (addr_q[39:28] == ecam_base);
  assign ecam_shape_ok = (len_q == '0) && (size_q <= 3'd2);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_route[p] = ((bus == port_cfg[p].sec_bus) && (bus != 8'd0) && (device == 5'd0)) ||
                     ((bus > port_cfg[p].sec_bus) && (bus <= port_cfg[p].sub_bus));
    end
  end

  always_comb begin
    cfg_any   = 1'b0;
    cfg_port  = 1'b0;
    cfg_type1 = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (cfg_route[p]) begin
        cfg_any   = 1'b1;
        cfg_port  = p[0];
        cfg_type1 = (bus != port_cfg[p].sec_bus);
      end
    end
  end

  // Result in priority order
  always_comb begin
    dec            = '0;
    dec.addr       = {24'd0, addr_q};
    dec.local_kind = RK_DECERR;
    if ((burst_q != AXI_BURST_INCR) || (size_q > 3'd3)) begin
      dec.local_ans  = 1'b1;
      dec.local_kind = RK_SLVERR;
    end else if (ecam_hit) begin
      if (!ecam_shape_ok) begin
        dec.local_ans  = 1'b1;
        dec.local_kind = RK_SLVERR;
      end else if (!cfg_any) begin
        dec.local_ans  = 1'b1;
        dec.local_kind = RK_ONES;
      end else begin
        dec.port   = cfg_port;
        dec.is_cfg = 1'b1;
        dec.type1  = cfg_type1;
      end
    end else if (win_any) begin
      dec.port = win_port;
      dec.addr = {win_page, addr_q[11:0]};
    end else begin
      dec.local_ans = 1'b1;
    end
  end

endmodule
