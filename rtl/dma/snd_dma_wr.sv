// =============================================================================
// snd_dma_wr.sv
// Memory write channels shared by both ports
// =============================================================================

module snd_dma_wr
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0] gate,
    input logic [NUM_PORTS-1:0] contained,

    // Write commands per port
    input  logic    [NUM_PORTS-1:0] cmd_valid,
    input  wr_cmd_t [NUM_PORTS-1:0] cmd,
    output logic    [NUM_PORTS-1:0] cmd_taken,

    // Posted buffer reads per port
    output logic [NUM_PORTS-1:0]                 rd_en,
    output logic [NUM_PORTS-1:0][PRX_HALF_W-1:0] rd_half,
    input  logic [NUM_PORTS-1:0][MEM_DATA_W-1:0] rd_data,

    // Progress per port
    output logic [ NUM_PORTS-1:0] readout_valid,
    output logic [POST_IDX_W-1:0] readout_entry,
    output logic [ NUM_PORTS-1:0] resp_valid,
    output logic [ NUM_PORTS-1:0] resp_error,

    // Memory write address
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  MEM_ID_W-1:0] m_axi_awid,
    output logic [MEM_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,

    // Memory write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [MEM_DATA_W-1:0] m_axi_wdata,
    output logic [MEM_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // Memory write response
    input  logic              m_axi_bvalid,
    output logic              m_axi_bready,
    input  logic [PORT_W-1:0] m_axi_bid,
    input  logic [       1:0] m_axi_bresp,

    output logic [OUTSTANDING_W-1:0] outstanding
);

  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int SKID_CNT_W = $clog2(WSKID_DEPTH + 1);

  logic    [   NUM_PORTS-1:0] aw_req;
  logic    [   NUM_PORTS-1:0] aw_grant;
  logic                       aw_open;
  logic                       aw_load;
  wr_cmd_t                    aw_cmd;
  logic    [      PORT_W-1:0] aw_port;

  logic                       order_in_ready;
  logic                       order_valid;
  logic                       order_pop;
  logic    [             2:0] order_count;
  logic                       skid_in_ready;
  worder_t                    order_in;
  worder_t                    order;

  logic    [   WR_BEAT_W-1:0] beat;
  logic                       beat_last;
  logic                       issue;
  logic                       line_needed;
  logic    [  MEM_STRB_W-1:0] beat_strb;

  logic                       read_valid;
  logic    [      PORT_W-1:0] read_port;
  logic    [      LANE_W-1:0] read_lane;
  logic    [  MEM_STRB_W-1:0] read_strb;
  logic                       read_last;
  logic    [  POST_IDX_W-1:0] read_entry;

  logic                       align_valid;
  logic    [      PORT_W-1:0] align_port;
  logic    [      LANE_W-1:0] align_lane;
  logic    [  MEM_STRB_W-1:0] align_strb;
  logic                       align_last;
  logic    [  MEM_DATA_W-1:0] read_line;
  logic    [  MEM_DATA_W-1:0] prev_line;
  logic    [2*MEM_DATA_W-1:0] line_pair;

  wbeat_t                     skid_in;
  wbeat_t                     skid_out;
  logic                       skid_valid;
  logic    [  SKID_CNT_W-1:0] skid_count;
  logic                       w_load;

  logic                       b_take;
  logic    [      PORT_W-1:0] b_port;

  // ===========================================================================
  // AW arbitration and register
  // ===========================================================================
  assign aw_req = cmd_valid & ~gate;
  assign aw_open = (!m_axi_awvalid || m_axi_awready) && order_in_ready &&
                   (outstanding != OUTSTANDING_W'(WRITES_MAX));
  assign aw_load = aw_open && (aw_req != '0);

  snd_rr_arb #(
      .N(NUM_PORTS)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (aw_req),
      .advance(aw_load),
      .grant  (aw_grant)
  );

  assign aw_port   = aw_grant[1] ? 1'b1 : 1'b0;
  assign aw_cmd    = cmd[aw_port];
  assign cmd_taken = aw_load ? aw_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awid    <= '0;
      m_axi_awaddr  <= '0;
      m_axi_awlen   <= '0;
    end else if (aw_load) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awid    <= MEM_ID_W'(aw_port);
      m_axi_awaddr  <= {aw_cmd.line, 5'd0};
      m_axi_awlen   <= AXI_LEN_W'(aw_cmd.beats_m1);
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awsize  = SIZE_32B;
  assign m_axi_awburst = BURST_INCR;

  // Writes counted from AW presentation to BRESP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(aw_load) - OUTSTANDING_W'(b_take);
    end
  end

  // ===========================================================================
  // W order queue
  // ===========================================================================
  assign order_in.port = aw_port;
  assign order_in.cmd  = aw_cmd;

  snd_fifo #(
      .WIDTH($bits(worder_t)),
      .DEPTH(WORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_load),
      .in_ready (order_in_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order),
      .count    (order_count)
  );

  // ===========================================================================
  // Buffer reads, one per W beat
  // ===========================================================================
  // A read is issued only while the skid buffer can take its beat, counting
  // both reads in flight and the beat leaving in this cycle. One beat waits in
  // the skid buffer while two are in flight, so WSKID_DEPTH is 3 for one beat
  // per cycle.
  assign issue     = order_valid &&
                     ((SKID_CNT_W + 1)'(skid_count) + (SKID_CNT_W + 1)'(read_valid) +
                      (SKID_CNT_W + 1)'(align_valid) <
                      (SKID_CNT_W + 1)'(WSKID_DEPTH) + (SKID_CNT_W + 1)'(w_load));
  assign beat_last = (beat == order.cmd.beats_m1);
  assign order_pop = issue && beat_last;

  // A burst that starts at a high lane can take one beat more than it has
  // lines in the buffer, and that last beat needs only the previous line.
  // Its read is skipped, because both of its halves lie past the TLP and RX
  // can be writing either of them.
  assign line_needed = ({beat, 3'd0} < order.cmd.dws);

  always_comb begin
    rd_en   = '0;
    rd_half = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_half[p] = order.cmd.base + PRX_HALF_W'({beat, 1'b0});
    end
    rd_en[order.port] = issue && line_needed;
  end

  // Strobes at the address lanes
  always_comb begin
    logic signed [9:0] index;
    beat_strb = '0;
    for (int lane = 0; lane < 8; lane++) begin
      index = 10'(signed'({1'b0, beat, 3'd0})) + 10'(lane) - 10'(order.cmd.lane);
      if ((index >= 0) && (index < 10'(order.cmd.dws))) begin
        if (index == 0) begin
          beat_strb[lane*4+:4] = order.cmd.first_be;
        end else if (index == 10'(order.cmd.dws) - 10'd1) begin
          beat_strb[lane*4+:4] = order.cmd.last_be;
        end else begin
          beat_strb[lane*4+:4] = 4'hF;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat       <= '0;
      read_valid <= 1'b0;
      read_port  <= '0;
      read_lane  <= '0;
      read_strb  <= '0;
      read_last  <= 1'b0;
      read_entry <= '0;
    end else begin
      read_valid <= issue;
      if (issue) begin
        beat       <= beat_last ? '0 : beat + 1'b1;
        read_port  <= order.port;
        read_lane  <= order.cmd.lane;
        read_strb  <= beat_strb;
        read_last  <= beat_last;
        read_entry <= order.cmd.entry;
      end
    end
  end

  // An entry is marked read out once its last read has been made, while its
  // data is still on the way. The space it frees is written again only after
  // the free has passed through the posted queue and RX, well after the
  // read data has been registered.
  always_comb begin
    readout_valid            = '0;
    readout_valid[read_port] = read_valid && read_last;
  end
  assign readout_entry = read_entry;

  // ===========================================================================
  // Read data stage
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_valid <= 1'b0;
      align_port  <= '0;
      align_lane  <= '0;
      align_strb  <= '0;
      align_last  <= 1'b0;
    end else begin
      align_valid <= read_valid;
      if (read_valid) begin
        align_port <= read_port;
        align_lane <= read_lane;
        align_strb <= read_strb;
        align_last <= read_last;
      end
    end
  end

  // ===========================================================================
  // Realignment into the skid buffer
  // ===========================================================================
  // Payload sits packed from the buffer half, so each beat joins the line just
  // read with the previous one. Beat 0 takes garbage below its first lane,
  // and a last beat without a read takes the held read data from the first
  // lane up. Neither carries a strobe. The held data is still the previous
  // beat's line, because the read data of the port changes only two cycles
  // after its next read, which comes after the beat without a read.
  assign read_line = rd_data[align_port];
  assign line_pair = {read_line, prev_line};

  always_ff @(posedge clk) begin
    if (align_valid) begin
      prev_line <= read_line;
    end
  end

  always_comb begin
    skid_in      = '0;
    skid_in.port = align_port;
    skid_in.data = line_pair[32*(6'd8-6'(align_lane))+:MEM_DATA_W];
    skid_in.strb = align_strb;
    skid_in.last = align_last;
  end

  snd_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WSKID_DEPTH)
  ) u_skid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (align_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in),
      .out_valid(skid_valid),
      .out_ready(w_load),
      .out_data (skid_out),
      .count    (skid_count)
  );

  // ===========================================================================
  // W register
  // ===========================================================================
  // A beat of a gated port loaded from now on carries no strobe, so the burst
  // still completes in AW order.
  assign w_load = skid_valid && (!m_axi_wvalid || m_axi_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      m_axi_wdata  <= '0;
      m_axi_wstrb  <= '0;
      m_axi_wlast  <= 1'b0;
    end else if (w_load) begin
      m_axi_wvalid <= 1'b1;
      m_axi_wdata  <= gate[skid_out.port] ? '0 : skid_out.data;
      m_axi_wstrb  <= gate[skid_out.port] ? '0 : skid_out.strb;
      m_axi_wlast  <= skid_out.last;
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
    end
  end

  assign b_take = m_axi_bvalid && m_axi_bready;
  assign b_port = m_axi_bid;

  // Errors of a contained port are dropped, and those of a draining port count
  always_comb begin
    resp_valid         = '0;
    resp_error         = '0;
    resp_valid[b_port] = b_take;
    resp_error[b_port] = b_take && (m_axi_bresp != 2'b00) && !contained[b_port];
  end

endmodule
