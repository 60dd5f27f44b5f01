// =============================================================================
// snd_dma_slots_fv.sv
// Proof harness of the device read staging slots
// =============================================================================

module snd_dma_slots_fv
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
  input logic                              clk,
  input logic                              rst_n,

  // Modes and port state
  input mps_e                              mps,
  input rcb_e                              rcb,
  input logic [15:0]                       req_id,
  input logic                              db_enable,
  input logic [27:0]                       db_base,
  input logic [27:0]                       db_limit,
  input logic                              gate,
  input logic [SEQ_W-1:0]                  retired,

  // Device reads
  input logic                              np_valid,
  input logic [TLP_HDR_W-1:0]              np_hdr,
  input logic [SEQ_W-1:0]                  np_stamp,
  input logic                              np_unsup,

  // Memory read channel
  input logic                              ar_grant,
  input logic                              r_valid,
  input logic [SLOT_W-1:0]                 r_slot,
  input logic                              r_last,
  input logic                              r_error,

  // Other port of the beat engine and the output queues
  input logic                              other_valid,
  input cpl_cmd_t                          other_cmd,
  input logic [MEM_DATA_W-1:0]             stage_rd_data,
  input logic [NUM_PORTS-1:0]              hdr_pop,
  input logic [NUM_PORTS-1:0]              beat_pop
);

  // Reduced sizes, so that the slots fill and wrap
`ifdef SND_FV_SHIPPED
  localparam int SLOTS     = SLOTS_PER_PORT;
  localparam int RING      = DRD_RING;
`else
  localparam int SLOTS     = 4;
  localparam int RING      = 4;
`endif
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int PTR_W     = SLOT_BITS + 1;
  localparam int RING_PTR  = $clog2(RING) + 1;

  typedef logic [SLOTS-1:0] slot_vec_t;

  logic                    ar_req;
  logic [MEM_ADDR_W-1:0]   ar_addr;
  logic [AR_LEN_W-1:0]     ar_len;
  logic [SLOT_W-1:0]       ar_slot;
  logic [SLOT_LINE_W-1:0]  r_line;
  logic                    plan_valid;
  cpl_cmd_t                plan_cmd;
  logic [NUM_PORTS-1:0]    cpl_grant;
  logic [NUM_PORTS-1:0]    slot_release;
  logic [1:0]              slot_release_count;
  logic                    ur_error;
  logic                    ca_error;
  logic [TLP_HDR_W-1:0]    ca_hdr;
  logic                    idle;
  logic                    stage_rd_en;
  logic [STAGE_LINE_W-1:0] stage_rd_line;
  logic [NUM_PORTS-1:0]    hdr_push;
  logic [TLP_HDR_W-1:0]    hdr_data;
  logic [NUM_PORTS-1:0]    beat_push;
  cbeat_t                  beat_data;
  logic [NUM_PORTS-1:0]    engine_busy;

  snd_dma_rdq #(
    .SLOTS (SLOTS),
    .RING  (RING)
  ) u_rdq (
    .clk                (clk),
    .rst_n              (rst_n),
    .mps                (mps),
    .rcb                (rcb),
    .req_id             (req_id),
    .db_enable          (db_enable),
    .db_base            (db_base),
    .db_limit           (db_limit),
    .gate               (gate),
    .retired            (retired),
    .np_valid           (np_valid),
    .np_hdr             (np_hdr),
    .np_stamp           (np_stamp),
    .np_unsup           (np_unsup),
    .ar_req             (ar_req),
    .ar_addr            (ar_addr),
    .ar_len             (ar_len),
    .ar_slot            (ar_slot),
    .ar_grant           (ar_grant),
    .r_valid            (r_valid),
    .r_slot             (r_slot),
    .r_last             (r_last),
    .r_error            (r_error),
    .r_line             (r_line),
    .cpl_valid          (plan_valid),
    .cpl_cmd            (plan_cmd),
    .cpl_grant          (cpl_grant[0]),
    .slot_release       (slot_release[0]),
    .slot_release_count (slot_release_count),
    .ur_error           (ur_error),
    .ca_error           (ca_error),
    .ca_hdr             (ca_hdr),
    .idle               (idle)
  );

  // The engine is shared, port 1 offers free commands
  snd_dma_cplgen u_cplgen (
    .clk                (clk),
    .rst_n              (rst_n),
    .cpl_valid          ({other_valid, plan_valid}),
    .cpl_cmd            ({other_cmd, plan_cmd}),
    .cpl_grant          (cpl_grant),
    .slot_release       (slot_release),
    .slot_release_count (slot_release_count),
    .stage_rd_en        (stage_rd_en),
    .stage_rd_line      (stage_rd_line),
    .stage_rd_data      (stage_rd_data),
    .hdr_push           (hdr_push),
    .hdr_data           (hdr_data),
    .beat_push          (beat_push),
    .beat_data          (beat_data),
    .hdr_pop            (hdr_pop),
    .beat_pop           (beat_pop),
    .busy               (engine_busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The AR arbiter grants only a request, memory answers only a slot with a
  // read in flight, and the receive checker never overfills the read ring.
  logic      started = 1'b0;
  slot_vec_t in_flight;
  logic [SLOT_BITS-1:0] r_index;

  assign r_index = r_slot[SLOT_BITS-1:0];

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (!ar_grant || ar_req);
    if (r_valid) begin
      assume ((r_slot >> SLOT_BITS) == '0);
      assume (in_flight[r_index]);
    end
    if (np_valid) begin
      assume (RING_PTR'(u_rdq.alloc_ptr - u_rdq.plan_ptr) < RING_PTR'(RING));
    end
  end

  // ===========================================================================
  // Own record of the slots
  // ===========================================================================
  // A slot is held from its AR (or the stand-in taken while gated) until it
  // is released, and in flight from its AR to its RLAST.
  logic [SLOT_BITS-1:0] alloc_index;
  logic [SLOT_BITS-1:0] free_index;
  logic [SLOT_BITS-1:0] free_second;
  logic                 take;
  logic                 drain_free;
  slot_vec_t            release_hit;
  slot_vec_t            held;

  assign alloc_index = u_rdq.slot_alloc[SLOT_BITS-1:0];
  assign free_index  = u_rdq.slot_free[SLOT_BITS-1:0];
  assign free_second = free_index + 1'b1;
  assign take        = u_rdq.slot_take;
  assign drain_free  = u_rdq.drain_free;

  always_comb begin
    release_hit = '0;
    if (slot_release[0]) begin
      if (slot_release_count != 2'd0) begin
        release_hit[free_index] = 1'b1;
      end
      if (slot_release_count == 2'd2) begin
        release_hit[free_second] = 1'b1;
      end
    end else if (drain_free) begin
      release_hit[free_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held      <= '0;
      in_flight <= '0;
    end else begin
      held <= held & ~release_hit;
      if (take) begin
        held[alloc_index] <= 1'b1;
      end
      if (r_valid && r_last) begin
        in_flight[r_index] <= 1'b0;
      end
      if (ar_grant) begin
        in_flight[alloc_index] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Exclusive ownership, nothing lost or freed twice
  // ===========================================================================
  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] planned;
  logic [2:0]       pending;
  slot_vec_t        window;
  slot_vec_t        consumed;
  logic             run_own;
  logic             run_ended;
  logic [7:0]       run_last_dw;
  slot_vec_t        reading;

  assign used    = u_rdq.slot_alloc - u_rdq.slot_free;
  assign planned = u_rdq.plan_slot - u_rdq.slot_free;

  // Frees granted to the engine and not yet returned
  always_comb begin
    pending = '0;
    if (u_cplgen.run && (u_cplgen.run_port == 1'b0)) begin
      pending = pending + 3'(u_cplgen.run_frees);
    end
    if (slot_release[0]) begin
      pending = pending + 3'(slot_release_count);
    end
  end

  // Slots the engine has still to read for a completion of port 0, the
  // first slot of the completion and the next one if it crosses into it
  assign run_own     = u_cplgen.run && (u_cplgen.run_port == 1'b0);
  assign run_last_dw = u_cplgen.run_first + 8'(u_cplgen.run_left) - 8'd1;

  always_comb begin
    reading = '0;
    if (run_own) begin
      reading[u_cplgen.run_slot[SLOT_BITS-1:0]] = 1'b1;
      if (run_last_dw[REGION_DW_W] != u_cplgen.run_start[REGION_DW_W]) begin
        reading[SLOT_BITS'(u_cplgen.run_slot[SLOT_BITS-1:0] + 1'b1)] = 1'b1;
      end
    end
  end

  // Release reported in the cycle after the last read of a completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_ended <= 1'b0;
    end else begin
      run_ended <= run_own && !u_cplgen.run_prime && u_cplgen.run_eop;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      window[s]   = PTR_W'(SLOT_BITS'(SLOT_BITS'(s) - free_index)) < used;
      consumed[s] = PTR_W'(SLOT_BITS'(SLOT_BITS'(s) - free_index)) < planned;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // A slot is taken only when free, and its AR carries its number
      if (take) begin
        assert (!held[alloc_index] && !in_flight[alloc_index]);
      end
      if (ar_req) begin
        assert (ar_slot == SLOT_W'(alloc_index));
      end

      // Neither released nor taken while a granted completion reads it
      assert ((reading & ~held) == '0);
      assert ((release_hit & reading) == '0);
      if (take) begin
        assert (!reading[alloc_index]);
      end

      // Released only while held, with its data in, and once
      assert ((release_hit & ~held) == '0);
      assert ((release_hit & in_flight) == '0);
      assert (!(slot_release[0] && drain_free));

      // A completion reads only held slots whose data is in
      if (plan_valid && plan_cmd.data) begin
        assert (held[plan_cmd.slot[SLOT_BITS-1:0]] && !in_flight[plan_cmd.slot[SLOT_BITS-1:0]]);
      end

      // Slot state against the record
      assert (used <= PTR_W'(SLOTS));
      assert (held == window);
      assert ((in_flight & ~held) == '0);
      assert ((u_rdq.slot_done & ~held) == '0);
      assert ((u_rdq.slot_done & in_flight) == '0);
      assert (((held & ~in_flight) & ~u_rdq.slot_done) == '0);
      assert (planned <= used);
      assert ((consumed & ~u_rdq.slot_done) == '0);
      assert (planned == PTR_W'(pending));
      assert (!(u_cplgen.run && (u_cplgen.run_port == 1'b0)) || (u_cplgen.run_frees <= 2'd2));
      assert (slot_release[0] == run_ended);
      assert (u_rdq.engine_reading == (run_own || slot_release[0]));
    end
  end

  // ===========================================================================
  // Beats of port 0 against their staging reads
  // ===========================================================================
  // The staging read data comes two cycles after its read. Every read but the
  // priming one pushes one data beat then, and the port stays busy meanwhile.
  logic read_beat;
  logic read_one;
  logic read_two;

  assign read_beat = stage_rd_en && !u_cplgen.run_prime && (stage_rd_line[STAGE_LINE_W-1] == 1'b0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_one <= 1'b0;
      read_two <= 1'b0;
    end else begin
      read_one <= read_beat;
      read_two <= read_one;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert ((beat_push[0] && u_cplgen.out_data) == read_two);
      if (read_beat || read_one || read_two || beat_push[0]) begin
        assert (engine_busy[0]);
      end
    end
  end

`ifdef SND_FV_COVER
  // ===========================================================================
  // Reach of the reduced slots
  // ===========================================================================
  // Planner drain code, for the drain held back by the engine
  localparam logic [1:0] PLAN_DRAIN_CODE = 2'd2;

  logic wrapped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrapped <= 1'b0;
    end else if (take && (u_rdq.slot_alloc == PTR_W'(SLOTS))) begin
      wrapped <= 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      cover (used == PTR_W'(SLOTS));
      cover (slot_release[0] && (slot_release_count == 2'd2));
      cover (drain_free);
      cover (wrapped && (used == PTR_W'(SLOTS)));
      cover (wrapped && slot_release[0] && (used == PTR_W'(1)));
      cover (wrapped && drain_free && (in_flight != '0));
      cover ((u_rdq.plan_state == PLAN_DRAIN_CODE) && (u_rdq.plan_slot == u_rdq.slot_free) &&
             u_rdq.slot_done[free_index] && reading[free_index]);
      cover (beat_push[0] && u_cplgen.out_data && !beat_data.sop);
    end
  end

`endif
endmodule
