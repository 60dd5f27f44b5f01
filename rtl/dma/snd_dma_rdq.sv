// =============================================================================
// snd_dma_rdq.sv
// Device read ring, AR walk and completion planner
// =============================================================================

module snd_dma_rdq
  import snd_pkg::*;
  import snd_dma_pkg::*;
#(
    parameter int SLOTS = SLOTS_PER_PORT,
    parameter int RING  = DRD_RING
) (
    input logic clk,
    input logic rst_n,

    input mps_e             mps,
    input rcb_e             rcb,
    input logic [     15:0] req_id,
    input logic             db_enable,
    input logic [     27:0] db_base,
    input logic [     27:0] db_limit,
    input logic             gate,
    input logic [SEQ_W-1:0] retired,

    // Requests from the receive checker
    input logic                 np_valid,
    input logic [TLP_HDR_W-1:0] np_hdr,
    input logic [    SEQ_W-1:0] np_stamp,
    input logic                 np_unsup,

    // AXI read requests
    output logic                  ar_req,
    output logic [MEM_ADDR_W-1:0] ar_addr,
    output logic [  AR_LEN_W-1:0] ar_len,
    output logic [    SLOT_W-1:0] ar_slot,
    input  logic                  ar_grant,

    // Read data of this port's slots
    input  logic                   r_valid,
    input  logic [     SLOT_W-1:0] r_slot,
    input  logic                   r_last,
    input  logic                   r_error,
    output logic [SLOT_LINE_W-1:0] r_line,

    // Completions toward the beat engine
    output logic           cpl_valid,
    output cpl_cmd_t       cpl_cmd,
    input  logic           cpl_grant,
    input  logic           slot_release,
    input  logic     [1:0] slot_release_count,

    // Errors
    output logic                 ur_error,
    output logic                 ca_error,
    output logic [TLP_HDR_W-1:0] ca_hdr,

    output logic idle
);

  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int SLOT_PTR_BITS = SLOT_BITS + 1;
  localparam int RING_IDX_W = $clog2(RING);
  localparam int RING_PTR_W = RING_IDX_W + 1;

  // A read may end exactly at 2^40, so end addresses carry one more bit
  localparam int DW_END_W = DW_ADDR_W + 1;

  typedef enum logic [1:0] {
    PLAN_IDLE   = 2'd0,
    PLAN_SEND   = 2'd1,
    PLAN_DRAIN  = 2'd2,
    PLAN_SINGLE = 2'd3
  } plan_state_e;

  // ===========================================================================
  // Request capture
  // ===========================================================================
  rd_entry_t                  ring         [RING];
  logic      [      RING-1:0] met;
  logic      [RING_PTR_W-1:0] alloc_ptr;
  logic      [RING_PTR_W-1:0] walk_ptr;
  logic      [RING_PTR_W-1:0] plan_ptr;

  fmt_type_t                  np_fmt;
  logic      [          63:2] np_addr;
  logic      [  RD_LEN_W-1:0] np_dws;
  logic      [           3:0] np_first_be;
  logic      [           3:0] np_last_be;
  logic      [           1:0] first_offset;
  logic      [           1:0] first_top;
  logic      [           1:0] last_top;
  logic                       np_mem;
  logic                       np_atomic;
  logic                       np_cas;
  logic                       np_doorbell;
  rd_entry_t                  entry_in;

  assign np_fmt = hdr_fmt_type(np_hdr);
  assign np_addr = hdr_addr(np_hdr) [63:2];
  assign np_dws = (hdr_length(np_hdr) == '0) ? RD_LEN_W'(1024) : RD_LEN_W'(hdr_length(np_hdr));
  assign np_first_be = hdr_first_be(np_hdr);
  assign np_last_be = hdr_last_be(np_hdr);
  assign np_mem      = (np_fmt == FT_MRD32) || (np_fmt == FT_MRD64) ||
                       (np_fmt == FT_MRDLK32) || (np_fmt == FT_MRDLK64);
  assign np_cas      = (np_fmt == FT_CAS32) || (np_fmt == FT_CAS64);
  assign np_atomic   = (np_fmt == FT_FETCHADD32) || (np_fmt == FT_FETCHADD64) ||
                       (np_fmt == FT_SWAP32) || (np_fmt == FT_SWAP64) || np_cas;
  assign np_doorbell = db_enable && (np_addr[63:MEM_ADDR_W] == '0) &&
                       (np_addr[MEM_ADDR_W-1:12] >= db_base) &&
                       (np_addr[MEM_ADDR_W-1:12] <= db_limit);

  // Byte enable extents
  always_comb begin
    casez (np_first_be)
      4'b???1: first_offset = 2'd0;
      4'b??10: first_offset = 2'd1;
      4'b?100: first_offset = 2'd2;
      4'b1000: first_offset = 2'd3;
      default: first_offset = 2'd0;
    endcase
    casez (np_first_be)
      4'b1???: first_top = 2'd3;
      4'b01??: first_top = 2'd2;
      4'b001?: first_top = 2'd1;
      default: first_top = 2'd0;
    endcase
    casez (np_last_be)
      4'b1???: last_top = 2'd3;
      4'b01??: last_top = 2'd2;
      4'b001?: last_top = 2'd1;
      default: last_top = 2'd0;
    endcase
  end

  always_comb begin
    entry_in        = '0;
    entry_in.dw0    = np_hdr[DW0+:32];
    entry_in.dw1    = np_hdr[DW1+:32];
    entry_in.addr   = np_addr[MEM_ADDR_W-1:2];
    entry_in.dws    = np_dws;
    entry_in.lower  = {np_addr[6:2], first_offset};
    entry_in.unsup  = np_unsup || !np_mem || np_doorbell;
    entry_in.zero   = (np_dws == RD_LEN_W'(1)) && (np_first_be == 4'd0) && !entry_in.unsup;
    entry_in.mem    = np_mem || np_atomic;
    entry_in.locked = (np_fmt == FT_MRDLK32) || (np_fmt == FT_MRDLK64);
    entry_in.wide   = hdr_is_4dw(np_hdr);
    entry_in.stamp  = np_stamp;
    // An AtomicOp counts its operand size, which is half the payload for CAS
    if (np_atomic) begin
      entry_in.byte_count = np_cas ? BC_W'({np_dws, 1'b0}) : {np_dws, 2'b00};
    end else if (np_dws == RD_LEN_W'(1)) begin
      entry_in.byte_count = (np_first_be == 4'd0) ? BC_W'(1) :
                            BC_W'(first_top) - BC_W'(first_offset) + BC_W'(1);
    end else begin
      entry_in.byte_count = {np_dws, 2'b00} - BC_W'(first_offset) - BC_W'(2'd3 - last_top);
    end
  end

  always_ff @(posedge clk) begin
    if (np_valid) begin
      ring[alloc_ptr[RING_IDX_W-1:0]] <= entry_in;
    end
  end

  // Sticky fence bits, so a long wait never wraps the modulo compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      met <= '0;
    end else begin
      for (int i = 0; i < RING; i++) begin
        if (np_valid && (alloc_ptr[RING_IDX_W-1:0] == RING_IDX_W'(i))) begin
          met[i] <= seq_reached(retired, np_stamp);
        end else if (seq_reached(retired, ring[i].stamp)) begin
          met[i] <= 1'b1;
        end
      end
    end
  end

  assign ur_error = np_valid && entry_in.unsup && !gate;

  // ===========================================================================
  // Staging slots
  // ===========================================================================
  logic [SLOT_PTR_BITS-1:0]                  slot_alloc;
  logic [SLOT_PTR_BITS-1:0]                  slot_free;
  logic [        SLOTS-1:0]                  slot_done;
  logic [        SLOTS-1:0]                  slot_error;
  logic [        SLOTS-1:0][SLOT_LINE_W-1:0] slot_line;
  logic                                      slot_room;
  logic                                      slot_take;
  logic                                      slot_fake;
  logic                                      drain_free;
  logic                                      engine_reading;
  logic [              1:0]                  free_count;

  assign slot_room = (slot_alloc - slot_free) != SLOT_PTR_BITS'(SLOTS);
  assign r_line    = slot_line[r_slot[SLOT_BITS-1:0]];

  // ===========================================================================
  // AR walk
  // ===========================================================================
  logic                  walk_busy;
  logic [ DW_ADDR_W-1:3] walk_addr;
  logic [  DW_END_W-1:0] walk_end;
  logic [  DW_END_W-1:0] region_next;
  logic [  DW_END_W-1:0] region_end;
  logic [           6:3] region_tail;
  logic [RING_IDX_W-1:0] walk_idx;
  logic                  walk_plain;
  logic                  walk_skip;
  logic                  walk_start;

  assign walk_idx    = walk_ptr[RING_IDX_W-1:0];
  assign walk_plain  = !ring[walk_idx].unsup && !ring[walk_idx].zero;
  assign walk_skip   = !walk_busy && (walk_ptr != alloc_ptr) && !walk_plain;
  assign walk_start  = !walk_busy && (walk_ptr != alloc_ptr) && walk_plain && (met[walk_idx] || gate);

  assign region_next = {{1'b0, walk_addr[DW_ADDR_W-1:REGION_DW_W]} + 1'b1, REGION_DW_W'(0)};
  assign region_end  = (region_next < walk_end) ? region_next : walk_end;
  assign region_tail = 4'((region_end[6:0] - 7'd1) >> 3);

  assign ar_req      = walk_busy && slot_room && !gate;
  assign ar_addr     = {walk_addr, 5'd0};
  assign ar_len      = region_tail - walk_addr[6:3];
  assign slot_fake   = walk_busy && slot_room && gate;
  assign slot_take   = ar_grant || slot_fake;

  always_comb begin
    ar_slot                = '0;
    ar_slot[SLOT_BITS-1:0] = slot_alloc[SLOT_BITS-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_ptr  <= '0;
      walk_busy <= 1'b0;
      walk_addr <= '0;
      walk_end  <= '0;
    end else begin
      if (walk_skip) begin
        walk_ptr <= walk_ptr + 1'b1;
      end else if (walk_start) begin
        walk_busy <= 1'b1;
        walk_addr <= ring[walk_idx].addr[DW_ADDR_W-1:3];
        walk_end  <= DW_END_W'(ring[walk_idx].addr) + DW_END_W'(ring[walk_idx].dws);
      end else if (slot_take) begin
        walk_addr <= region_end[DW_ADDR_W-1:3];
        if (region_end == walk_end) begin
          walk_busy <= 1'b0;
          walk_ptr  <= walk_ptr + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Completion planner
  // ===========================================================================
  plan_state_e                     plan_state;
  logic        [             31:0] plan_dw0;
  logic        [             31:0] plan_dw1;
  logic        [    DW_ADDR_W-1:0] plan_base;
  logic                            plan_wide;
  logic                            plan_locked;
  logic                            plan_zero;
  logic        [   RING_IDX_W-1:0] head;
  logic        [    DW_ADDR_W-1:0] plan_addr;
  logic        [     DW_END_W-1:0] plan_end;
  logic        [         BC_W-1:0] plan_bc;
  logic        [              6:0] plan_lower;
  logic        [SLOT_PTR_BITS-1:0] plan_slot;
  logic        [              2:0] plan_status;
  logic                            plan_abort;
  logic                            plan_load;
  logic                            plan_release;

  logic        [     DW_END_W-1:0] mps_end;
  logic        [     DW_END_W-1:0] cpl_end;
  logic                            cpl_last;
  logic        [     CPL_DW_W-1:0] cpl_dws;
  logic        [              7:0] cpl_span;
  logic                            cpl_cross;
  logic                            cpl_region_end;
  logic        [    SLOT_BITS-1:0] slot_next;
  logic                            data_in;
  logic                            data_bad;
  logic        [     DW_END_W-1:0] drain_next;

  assign head = plan_ptr[RING_IDX_W-1:0];
  assign plan_load = (plan_state == PLAN_IDLE) && (plan_ptr != alloc_ptr) &&
                     ((plan_ptr != walk_ptr) || walk_busy) &&
                     (met[head] || gate);

  // End at the last RCB boundary within MPS, or at the request end
  always_comb begin
    mps_end = DW_END_W'(plan_addr) + ((mps == MPS_256) ? DW_END_W'(64) : DW_END_W'(32));
    if (rcb == RCB_128) begin
      mps_end[4:0] = '0;
    end else begin
      mps_end[3:0] = '0;
    end
  end

  assign cpl_last = !(mps_end < plan_end);
  assign cpl_end = cpl_last ? plan_end : mps_end;
  assign cpl_dws = CPL_DW_W'(cpl_end - DW_END_W'(plan_addr));
  assign cpl_span = 8'(plan_addr[REGION_DW_W-1:0]) + 8'(cpl_dws) - 8'd1;
  assign cpl_cross = cpl_span[REGION_DW_W];
  assign cpl_region_end = cpl_last || (cpl_end[REGION_DW_W-1:0] == '0);
  assign slot_next = plan_slot[SLOT_BITS-1:0] + 1'b1;
  assign data_in = slot_done[plan_slot[SLOT_BITS-1:0]] && (!cpl_cross || slot_done[slot_next]);
  assign data_bad = slot_error[plan_slot[SLOT_BITS-1:0]] || (cpl_cross && slot_error[slot_next]);
  assign free_count = 2'(cpl_cross) + 2'(cpl_region_end);
  assign drain_next = {{1'b0, plan_addr[DW_ADDR_W-1:REGION_DW_W]} + 1'b1, REGION_DW_W'(0)};

  // A drained slot is released only once the engine has released every
  // earlier slot of the port, which keeps the free pointer in order. It also
  // waits for the engine to finish the completion granted last, because a
  // completion that ends inside the slot frees nothing and still reads it.
  assign drain_free = (plan_state == PLAN_DRAIN) && (plan_slot == slot_free) &&
                      (slot_free != slot_alloc) && slot_done[plan_slot[SLOT_BITS-1:0]] &&
                      !engine_reading;

  always_comb begin
    cpl_valid = 1'b0;
    if (!gate) begin
      if (plan_state == PLAN_SEND) begin
        cpl_valid = data_in && !data_bad;
      end else if (plan_state == PLAN_SINGLE) begin
        cpl_valid = 1'b1;
      end
    end
  end

  // Completion header
  always_comb begin
    logic [ 7:0] fmt;
    logic [ 9:0] length;
    logic [11:0] count;
    logic [ 6:0] lower;
    logic [ 2:0] status;
    if (plan_state == PLAN_SEND) begin
      fmt    = plan_locked ? FT_CPLDLK : FT_CPLD;
      length = 10'(cpl_dws);
      status = CPL_SC;
      count  = plan_bc[11:0];
      lower  = plan_lower;
    end else if (plan_zero && !plan_abort) begin
      fmt    = plan_locked ? FT_CPLDLK : FT_CPLD;
      length = 10'd1;
      status = CPL_SC;
      count  = 12'd1;
      lower  = plan_lower;
    end else begin
      fmt    = plan_locked ? FT_CPLLK : FT_CPL;
      length = 10'd0;
      status = plan_status;
      count  = plan_bc[11:0];
      lower  = plan_lower;
    end
    cpl_cmd = '0;
    cpl_cmd.hdr[DW0+:32] = {
      fmt, 1'b0, plan_dw0[22:20], 1'b0, plan_dw0[18], 4'b0000, plan_dw0[13:12], 2'b00, length
    };
    cpl_cmd.hdr[DW1+:32] = {req_id, status, 1'b0, count};
    cpl_cmd.hdr[DW2+:32] = {plan_dw1[31:16], plan_dw1[15:8], 1'b0, lower};
    cpl_cmd.data = (plan_state == PLAN_SEND);
    cpl_cmd.zero = (plan_state == PLAN_SINGLE) && plan_zero && !plan_abort;
    cpl_cmd.start = plan_addr[7:0];
    cpl_cmd.dws = cpl_dws;
    cpl_cmd.slot[SLOT_BITS-1:0] = plan_slot[SLOT_BITS-1:0];
    cpl_cmd.frees = (plan_state == PLAN_SEND) ? free_count : 2'd0;
    cpl_cmd.last = (plan_state == PLAN_SINGLE) || cpl_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_state  <= PLAN_IDLE;
      plan_ptr    <= '0;
      plan_dw0    <= '0;
      plan_dw1    <= '0;
      plan_base   <= '0;
      plan_wide   <= 1'b0;
      plan_locked <= 1'b0;
      plan_zero   <= 1'b0;
      plan_addr   <= '0;
      plan_end    <= '0;
      plan_bc     <= '0;
      plan_lower  <= '0;
      plan_slot   <= '0;
      plan_status <= CPL_SC;
      plan_abort  <= 1'b0;
    end else begin
      unique case (plan_state)
        PLAN_IDLE: begin
          if (plan_load) begin
            plan_dw0    <= ring[head].dw0;
            plan_dw1    <= ring[head].dw1;
            plan_base   <= ring[head].addr;
            plan_wide   <= ring[head].wide;
            plan_locked <= ring[head].locked;
            plan_zero   <= ring[head].zero;
            plan_addr   <= ring[head].addr;
            plan_end    <= DW_END_W'(ring[head].addr) + DW_END_W'(ring[head].dws);
            plan_abort  <= 1'b0;
            plan_status <= CPL_SC;
            if (ring[head].unsup) begin
              plan_state  <= PLAN_SINGLE;
              plan_status <= CPL_UR;
              plan_bc     <= ring[head].mem ? ring[head].byte_count : BC_W'(4);
              plan_lower  <= '0;
            end else if (ring[head].zero) begin
              plan_state <= PLAN_SINGLE;
              plan_bc    <= BC_W'(1);
              plan_lower <= ring[head].lower;
            end else begin
              plan_state <= gate ? PLAN_DRAIN : PLAN_SEND;
              plan_bc    <= ring[head].byte_count;
              plan_lower <= ring[head].lower;
            end
          end
        end

        PLAN_SEND: begin
          if (gate) begin
            plan_state <= PLAN_DRAIN;
          end else if (data_in && data_bad) begin
            plan_state <= PLAN_DRAIN;
            plan_abort <= 1'b1;
          end else if (cpl_grant) begin
            plan_addr  <= cpl_end[DW_ADDR_W-1:0];
            plan_bc    <= plan_bc + BC_W'(plan_lower[1:0]) - {4'd0, cpl_dws, 2'b00};
            plan_lower <= {cpl_end[4:0], 2'b00};
            plan_slot  <= plan_slot + SLOT_PTR_BITS'(free_count);
            if (cpl_last) begin
              plan_state <= PLAN_IDLE;
            end
          end
        end

        PLAN_DRAIN: begin
          if (drain_free) begin
            plan_slot <= plan_slot + 1'b1;
            plan_addr <= drain_next[DW_ADDR_W-1:0];
            if (!(drain_next < plan_end)) begin
              plan_state  <= (plan_abort && !gate) ? PLAN_SINGLE : PLAN_IDLE;
              plan_status <= CPL_CA;
            end
          end
        end

        default: begin
          if (gate || cpl_grant) begin
            plan_state <= PLAN_IDLE;
          end
        end
      endcase

      if (plan_release) begin
        plan_ptr <= plan_ptr + 1'b1;
      end
    end
  end

  always_comb begin
    plan_release = 1'b0;
    unique case (plan_state)
      PLAN_SEND:   plan_release = !gate && cpl_grant && cpl_last;
      PLAN_DRAIN:  plan_release = drain_free && !(drain_next < plan_end) && !(plan_abort && !gate);
      PLAN_SINGLE: plan_release = gate || cpl_grant;
      default:     plan_release = 1'b0;
    endcase
  end

  // Completer abort, logged with the request header
  assign ca_error = (plan_state == PLAN_SINGLE) && cpl_grant && plan_abort;
  always_comb begin
    ca_hdr          = '0;
    ca_hdr[DW0+:32] = plan_dw0;
    ca_hdr[DW1+:32] = plan_dw1;
    if (plan_wide) begin
      ca_hdr[DW2+:32] = 32'(plan_base[DW_ADDR_W-1:30]);
      ca_hdr[DW3+:32] = {plan_base[29:0], 2'b00};
    end else begin
      ca_hdr[DW2+:32] = {plan_base[29:0], 2'b00};
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================
  // Engine reading a data completion of this port, from its grant until the
  // release that follows its last staging read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_reading <= 1'b0;
    end else if (cpl_grant && (plan_state == PLAN_SEND)) begin
      engine_reading <= 1'b1;
    end else if (slot_release) begin
      engine_reading <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_alloc <= '0;
      slot_free  <= '0;
      slot_done  <= '0;
      slot_error <= '0;
      slot_line  <= '0;
    end else begin
      if (slot_take) begin
        slot_alloc                            <= slot_alloc + 1'b1;
        slot_line[slot_alloc[SLOT_BITS-1:0]]  <= walk_addr[6:3];
        slot_done[slot_alloc[SLOT_BITS-1:0]]  <= slot_fake;
        slot_error[slot_alloc[SLOT_BITS-1:0]] <= slot_fake;
      end

      if (r_valid) begin
        slot_line[r_slot[SLOT_BITS-1:0]] <= slot_line[r_slot[SLOT_BITS-1:0]] + 1'b1;
        if (r_error) begin
          slot_error[r_slot[SLOT_BITS-1:0]] <= 1'b1;
        end
        if (r_last) begin
          slot_done[r_slot[SLOT_BITS-1:0]] <= 1'b1;
        end
      end

      if (slot_release) begin
        slot_free <= slot_free + SLOT_PTR_BITS'(slot_release_count);
        if (slot_release_count != 2'd0) begin
          slot_done[slot_free[SLOT_BITS-1:0]] <= 1'b0;
        end
        if (slot_release_count == 2'd2) begin
          slot_done[slot_free[SLOT_BITS-1:0]+1'b1] <= 1'b0;
        end
      end else if (drain_free) begin
        slot_free                           <= slot_free + 1'b1;
        slot_done[slot_free[SLOT_BITS-1:0]] <= 1'b0;
      end
    end
  end

  assign idle = (plan_ptr == alloc_ptr) && (plan_state == PLAN_IDLE) &&
                (slot_alloc == slot_free) && !walk_busy;

  // ===========================================================================
  // Ring allocation
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
    end else if (np_valid) begin
      alloc_ptr <= alloc_ptr + 1'b1;
    end
  end

endmodule
