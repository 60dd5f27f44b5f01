// =============================================================================
// snd_dma_post.sv
// Posted queue head, retirement ring and interrupts
// =============================================================================

module snd_dma_post
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        db_enable,
    input logic [27:0] db_base,
    input logic [27:0] db_limit,
    input logic        gate,
    input logic        flush,

    // Released descriptors
    input  logic                  post_valid,
    output logic                  post_ready,
    input  logic [ TLP_HDR_W-1:0] post_hdr,
    input  logic [PRX_HALF_W-1:0] post_base,
    output logic                  post_free,

    // Buffer read for the MSI data word
    output logic                  msi_rd_en,
    output logic [PRX_HALF_W-1:0] msi_rd_half,
    input  logic [          31:0] rd_word,

    // Write commands toward AW
    output logic    cmd_valid,
    input  logic    cmd_taken,
    output wr_cmd_t cmd,

    // Write progress
    input logic                  readout_valid,
    input logic [POST_IDX_W-1:0] readout_entry,
    input logic                  resp_valid,

    // Interrupt message request
    output logic        msi_req,
    output logic [15:0] msi_rid,
    output logic [31:0] msi_offset,
    output logic [31:0] msi_data,
    input  logic        msi_load,
    input  logic        msi_done,
    output logic [ 3:0] intx,

    output logic [SEQ_W-1:0] retired,
    output logic             idle
);

  typedef enum logic [2:0] {
    MSI_IDLE = 3'd0,
    MSI_READ = 3'd1,
    MSI_WORD = 3'd2,
    MSI_HOLD = 3'd3,
    MSI_SENT = 3'd4
  } msi_state_e;

  msi_state_e                  msi_state;
  logic       [          31:0] msi_word;

  logic       [POST_PTR_W-1:0] alloc_ptr;
  logic       [POST_PTR_W-1:0] free_ptr;
  logic       [POST_PTR_W-1:0] retire_ptr;
  logic       [POST_PTR_W-1:0] ring_count;
  logic       [ POST_RING-1:0] done;
  logic       [ POST_RING-1:0] read_out;
  logic                        ring_full;
  logic                        ring_empty;

  fmt_type_t                   fmt_type;
  logic       [          63:0] addr;
  logic       [           9:0] length;
  logic                        is_write;
  logic                        is_msg;
  logic                        is_intx;
  logic                        in_doorbell;
  post_kind_e                  kind;
  logic       [     WR_DW_W:0] lane_sum;

  logic                        accept;
  logic                        accept_done;
  logic                        apply_intx;
  logic                        drop_cmd;
  logic                        fifo_in_ready;
  logic                        fifo_out_valid;
  logic       [           1:0] cmd_count;
  logic                        resp_in_ready;
  logic       [  POST_IDX_W:0] resp_count;
  logic                        fifo_pop;
  wr_cmd_t                     fifo_in;
  logic                        resp_out_valid;
  logic       [POST_IDX_W-1:0] resp_entry;
  logic                        retire_now;
  logic                        free_now;

  // ===========================================================================
  // Classification
  // ===========================================================================
  assign fmt_type = hdr_fmt_type(post_hdr);
  assign addr = hdr_addr(post_hdr);
  assign length = hdr_length(post_hdr);
  assign is_write = (fmt_type == FT_MWR32) || (fmt_type == FT_MWR64);
  assign is_msg = !fmt_type[7] && fmt_type[5] && (fmt_type[4:3] == MSG_TYPE_HI[4:3]);
  assign is_intx = is_msg && (hdr_msg_code(post_hdr) [7:3] == MSG_ASSERT_INTA[7:3]);
  assign in_doorbell = db_enable && (addr[63:MEM_ADDR_W] == '0) &&
                       (addr[MEM_ADDR_W-1:12] >= db_base) &&
                       (addr[MEM_ADDR_W-1:12] <= db_limit);

  always_comb begin
    if (gate) begin
      kind = POST_DISCARD;
    end else if (is_write && (length == 10'd1) && in_doorbell) begin
      kind = POST_MSI;
    end else if (is_write) begin
      kind = POST_WRITE;
    end else if (is_intx) begin
      kind = POST_INTX;
    end else begin
      kind = POST_DISCARD;
    end
  end

  // ===========================================================================
  // Descriptor acceptance
  // ===========================================================================
  assign ring_count = alloc_ptr - retire_ptr;
  assign ring_full  = ring_count[POST_IDX_W];
  assign ring_empty = (ring_count == '0);

  always_comb begin
    accept      = 1'b0;
    accept_done = 1'b1;
    apply_intx  = 1'b0;
    if (post_valid) begin
      if (msi_state != MSI_IDLE) begin
        accept = ((msi_state == MSI_HOLD) && gate) || ((msi_state == MSI_SENT) && msi_done);
      end else begin
        unique case (kind)
          POST_WRITE: begin
            accept      = !ring_full && fifo_in_ready;
            accept_done = 1'b0;
          end
          POST_INTX: begin
            accept     = ring_empty;
            apply_intx = ring_empty;
          end
          POST_MSI: begin
            accept = 1'b0;
          end
          default: begin
            accept = !ring_full;
          end
        endcase
      end
    end
  end

  assign post_ready = accept;

  // ===========================================================================
  // Write commands
  // ===========================================================================
  assign lane_sum   = (WR_DW_W + 1)'(addr[4:2]) + (WR_DW_W + 1)'(length[WR_DW_W-1:0]) - 1'b1;

  always_comb begin
    fifo_in          = '0;
    fifo_in.line     = addr[MEM_ADDR_W-1:5];
    fifo_in.lane     = addr[4:2];
    fifo_in.beats_m1 = WR_BEAT_W'(lane_sum >> 3);
    fifo_in.dws      = length[WR_DW_W-1:0];
    fifo_in.first_be = hdr_first_be(post_hdr);
    fifo_in.last_be  = hdr_last_be(post_hdr);
    fifo_in.base     = post_base;
    fifo_in.entry    = alloc_ptr[POST_IDX_W-1:0];
  end

  snd_fifo #(
      .WIDTH($bits(wr_cmd_t)),
      .DEPTH(2)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (accept && !accept_done),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (cmd),
      .count    (cmd_count)
  );

  // Commands of a gated port are dropped here, never presented on AW
  assign drop_cmd  = fifo_out_valid && gate;
  assign cmd_valid = fifo_out_valid && !gate;
  assign fifo_pop  = cmd_taken || drop_cmd;

  // Entries awaiting BRESP in AW order
  snd_fifo #(
      .WIDTH(POST_IDX_W),
      .DEPTH(WRITES_MAX)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (cmd_taken),
      .in_ready (resp_in_ready),
      .in_data  (cmd.entry),
      .out_valid(resp_out_valid),
      .out_ready(resp_valid),
      .out_data (resp_entry),
      .count    (resp_count)
  );

  // ===========================================================================
  // Retirement ring
  // ===========================================================================
  assign retire_now = (retire_ptr != free_ptr) && done[retire_ptr[POST_IDX_W-1:0]];
  assign free_now   = (free_ptr != alloc_ptr) && read_out[free_ptr[POST_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr  <= '0;
      free_ptr   <= '0;
      retire_ptr <= '0;
      retired    <= '0;
      post_free  <= 1'b0;
      done       <= '0;
      read_out   <= '0;
    end else begin
      if (accept) begin
        alloc_ptr <= alloc_ptr + 1'b1;
      end
      if (free_now) begin
        free_ptr <= free_ptr + 1'b1;
      end
      if (retire_now) begin
        retire_ptr <= retire_ptr + 1'b1;
        retired    <= retired + 1'b1;
      end
      post_free <= free_now;

      for (int i = 0; i < POST_RING; i++) begin
        if (accept && (alloc_ptr[POST_IDX_W-1:0] == POST_IDX_W'(i))) begin
          done[i]     <= accept_done;
          read_out[i] <= accept_done;
        end else begin
          if ((resp_valid && (resp_entry == POST_IDX_W'(i))) ||
              (drop_cmd && (cmd.entry == POST_IDX_W'(i)))) begin
            done[i] <= 1'b1;
          end
          if ((readout_valid && (readout_entry == POST_IDX_W'(i))) ||
              (drop_cmd && (cmd.entry == POST_IDX_W'(i)))) begin
            read_out[i] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // MSI and INTx
  // ===========================================================================
  // The MSI reads its data word only once every older TLP of the port has
  // retired, so the W path holds no read of this port's buffer by then. The
  // word arrives two cycles after the read and is captured in MSI_WORD.
  assign msi_rd_en   = post_valid && (msi_state == MSI_IDLE) && (kind == POST_MSI) && ring_empty;
  assign msi_rd_half = post_base;
  assign msi_req     = post_valid && (msi_state == MSI_HOLD) && !gate;
  assign msi_rid     = hdr_req_id(post_hdr);
  assign msi_offset  = 32'(addr[MEM_ADDR_W-1:0] - {db_base, 12'd0});
  assign msi_data    = msi_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi_state <= MSI_IDLE;
      msi_word  <= '0;
      intx      <= '0;
    end else begin
      unique case (msi_state)
        MSI_IDLE: begin
          if (msi_rd_en) begin
            msi_state <= MSI_READ;
          end
        end
        MSI_READ: begin
          msi_state <= MSI_WORD;
        end
        MSI_WORD: begin
          msi_word  <= rd_word;
          msi_state <= MSI_HOLD;
        end
        MSI_HOLD: begin
          if (gate) begin
            msi_state <= MSI_IDLE;
          end else if (msi_load) begin
            msi_state <= MSI_SENT;
          end
        end
        MSI_SENT: begin
          if (msi_done) begin
            msi_state <= MSI_IDLE;
          end
        end
        default: begin
          msi_state <= MSI_IDLE;
        end
      endcase

      // Virtual wires fall with the link
      if (flush) begin
        intx <= '0;
      end else if (apply_intx) begin
        intx[hdr_msg_code(post_hdr) [1:0]] <= !hdr_msg_code(post_hdr) [2];
      end
    end
  end

  assign idle = ring_empty && (msi_state == MSI_IDLE);

endmodule
