// =============================================================================
// snd_dma_cplgen.sv
// Completion beat engine reading the staging RAM
// =============================================================================

module snd_dma_cplgen
  import snd_pkg::*;
  import snd_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Planned completions per port
    input  logic     [NUM_PORTS-1:0] cpl_valid,
    input  cpl_cmd_t [NUM_PORTS-1:0] cpl_cmd,
    output logic     [NUM_PORTS-1:0] cpl_grant,

    // End of the reads of a data completion, with the slots it frees
    output logic [NUM_PORTS-1:0] slot_release,
    output logic [          1:0] slot_release_count,

    // Staging read port
    output logic                    stage_rd_en,
    output logic [STAGE_LINE_W-1:0] stage_rd_line,
    input  logic [  MEM_DATA_W-1:0] stage_rd_data,

    // Output queues per port
    output logic   [NUM_PORTS-1:0] hdr_push,
    output logic   [TLP_HDR_W-1:0] hdr_data,
    output logic   [NUM_PORTS-1:0] beat_push,
    output cbeat_t                 beat_data,
    input  logic   [NUM_PORTS-1:0] hdr_pop,
    input  logic   [NUM_PORTS-1:0] beat_pop,

    output logic [NUM_PORTS-1:0] busy
);

  logic     [   NUM_PORTS-1:0][CPL_BEAT_CNT_W-1:0] beat_room;
  logic     [   NUM_PORTS-1:0][ CPL_HDR_CNT_W-1:0] hdr_room;
  logic     [   NUM_PORTS-1:0][CPL_BEAT_CNT_W-1:0] beats_needed;
  logic     [   NUM_PORTS-1:0]                     eligible;
  logic     [   NUM_PORTS-1:0]                     grant;
  logic                                            start;
  logic     [      PORT_W-1:0]                     start_port;
  cpl_cmd_t                                        start_cmd;

  logic                                            run;
  logic     [      PORT_W-1:0]                     run_port;
  logic                                            run_prime;
  logic     [             7:0]                     run_start;
  logic     [             7:0]                     run_first;
  logic     [    CPL_DW_W-1:0]                     run_left;
  logic     [      SLOT_W-1:0]                     run_slot;
  logic     [             1:0]                     run_frees;
  logic                                            run_last;
  logic                                            run_sop;
  logic                                            run_eop;
  logic     [             7:0]                     run_read;
  logic     [      SLOT_W-1:0]                     read_slot;
  logic     [  TLP_KEEP_W-1:0]                     run_keep;

  logic                                            fetch_valid;
  logic                                            fetch_read;
  logic                                            fetch_data;
  logic     [      PORT_W-1:0]                     fetch_port;
  logic     [             2:0]                     fetch_offset;
  logic     [  TLP_KEEP_W-1:0]                     fetch_keep;
  logic                                            fetch_sop;
  logic                                            fetch_eop;
  logic                                            fetch_last;

  logic                                            out_valid;
  logic                                            out_read;
  logic                                            out_data;
  logic     [      PORT_W-1:0]                     out_port;
  logic     [             3:0]                     out_pick;
  logic     [  TLP_KEEP_W-1:0]                     out_keep;
  logic                                            out_sop;
  logic                                            out_eop;
  logic                                            out_last;
  logic     [  MEM_DATA_W-1:0]                     prev_line;
  logic     [2*MEM_DATA_W-1:0]                     line_pair;

  // ===========================================================================
  // Start of a completion
  // ===========================================================================
  // A completion starts only when its port's queue has room for every beat,
  // so it streams to eop and never holds the engine against the other port.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      beats_needed[p] = cpl_cmd[p].data ?
                        CPL_BEAT_CNT_W'(((CPL_DW_W + 1)'(cpl_cmd[p].dws) + (CPL_DW_W + 1)'(3)) >> 2) :
                        CPL_BEAT_CNT_W'(1);
      eligible[p] = cpl_valid[p] && (beat_room[p] >= beats_needed[p]) && (hdr_room[p] != '0);
    end
  end

  snd_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .advance(start),
      .grant  (grant)
  );

  assign start      = !run && (eligible != '0);
  assign start_port = grant[1] ? 1'b1 : 1'b0;
  assign start_cmd  = cpl_cmd[start_port];
  assign cpl_grant  = start ? grant : '0;
  assign hdr_push   = cpl_grant;
  assign hdr_data   = start_cmd.hdr;

  // Queue room, reserved at start and returned as beats leave
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        beat_room[p] <= CPL_BEAT_CNT_W'(CPL_BEATS);
        hdr_room[p]  <= CPL_HDR_CNT_W'(CPL_HDRS);
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        beat_room[p] <= beat_room[p] + CPL_BEAT_CNT_W'(beat_pop[p]) - (cpl_grant[p] ? beats_needed[p] : '0);
        hdr_room[p]  <= hdr_room[p] + CPL_HDR_CNT_W'(hdr_pop[p]) - CPL_HDR_CNT_W'(cpl_grant[p]);
      end
    end
  end

  // ===========================================================================
  // Line reads
  // ===========================================================================
  // The first read of a data completion primes the line holding its first DW.
  // Every later read fetches the line of the last DW of one beat, and the
  // beat is cut from that line and the one before it.
  assign run_eop   = !run_prime && (run_left <= CPL_DW_W'(4));
  assign run_read  = run_prime ? run_first : run_first + 8'(run_eop ? run_left : CPL_DW_W'(4)) - 8'd1;
  assign read_slot = run_slot + SLOT_W'(run_read[REGION_DW_W] ^ run_start[REGION_DW_W]);

  always_comb begin
    run_keep = '1;
    if (run_left < CPL_DW_W'(4)) begin
      run_keep = TLP_KEEP_W'((1 << run_left[1:0]) - 1);
    end
  end

  assign stage_rd_en   = run;
  assign stage_rd_line = {run_port, read_slot, run_read[REGION_DW_W-1:3]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run                <= 1'b0;
      run_port           <= '0;
      run_prime          <= 1'b0;
      run_start          <= '0;
      run_first          <= '0;
      run_left           <= '0;
      run_slot           <= '0;
      run_frees          <= '0;
      run_last           <= 1'b0;
      run_sop            <= 1'b0;
      slot_release       <= '0;
      slot_release_count <= '0;
    end else begin
      slot_release <= '0;
      if (start && start_cmd.data) begin
        run       <= 1'b1;
        run_port  <= start_port;
        run_prime <= 1'b1;
        run_start <= start_cmd.start;
        run_first <= start_cmd.start;
        run_left  <= start_cmd.dws;
        run_slot  <= start_cmd.slot;
        run_frees <= start_cmd.frees;
        run_last  <= start_cmd.last;
        run_sop   <= 1'b1;
      end else if (run) begin
        run_prime <= 1'b0;
        if (!run_prime) begin
          run_first <= run_first + 8'd4;
          run_left  <= run_left - CPL_DW_W'(4);
          run_sop   <= 1'b0;
          // Every data completion reports the end of its reads, also one
          // that ends inside a slot and frees none
          if (run_eop) begin
            run                    <= 1'b0;
            slot_release[run_port] <= 1'b1;
            slot_release_count     <= run_frees;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  // The staging read data arrives two cycles after its read, so every beat,
  // with data or without, passes a fetch stage and an output stage. A beat
  // without data taking a shorter path would collide with the last data beat
  // of the completion before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      fetch_read   <= 1'b0;
      fetch_data   <= 1'b0;
      fetch_port   <= '0;
      fetch_offset <= '0;
      fetch_keep   <= '0;
      fetch_sop    <= 1'b0;
      fetch_eop    <= 1'b0;
      fetch_last   <= 1'b0;
    end else begin
      fetch_read <= run;
      if (start && !start_cmd.data) begin
        fetch_valid  <= 1'b1;
        fetch_data   <= 1'b0;
        fetch_port   <= start_port;
        fetch_offset <= '0;
        fetch_keep   <= start_cmd.zero ? TLP_KEEP_W'(1) : '0;
        fetch_sop    <= 1'b1;
        fetch_eop    <= 1'b1;
        fetch_last   <= start_cmd.last;
      end else begin
        fetch_valid  <= run && !run_prime;
        fetch_data   <= 1'b1;
        fetch_port   <= run_port;
        fetch_offset <= run_first[2:0];
        fetch_keep   <= run_keep;
        fetch_sop    <= run_sop;
        fetch_eop    <= run_eop;
        fetch_last   <= run_last && run_eop;
      end
    end
  end

  // Output stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_read  <= 1'b0;
      out_data  <= 1'b0;
      out_port  <= '0;
      out_pick  <= '0;
      out_keep  <= '0;
      out_sop   <= 1'b0;
      out_eop   <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= fetch_valid;
      out_read  <= fetch_read;
      out_data  <= fetch_data;
      out_port  <= fetch_port;
      out_pick  <= (fetch_offset > 3'd4) ? 4'(fetch_offset) : 4'(fetch_offset) + 4'd8;
      out_keep  <= fetch_keep;
      out_sop   <= fetch_sop;
      out_eop   <= fetch_eop;
      out_last  <= fetch_last;
    end
  end

  always_ff @(posedge clk) begin
    if (out_read) begin
      prev_line <= stage_rd_data;
    end
  end

  assign line_pair = {stage_rd_data, prev_line};

  always_comb begin
    beat_data           = '0;
    beat_data.data      = out_data ? line_pair[32*out_pick+:TLP_DATA_W] : '0;
    beat_data.keep      = out_keep;
    beat_data.sop       = out_sop;
    beat_data.eop       = out_eop;
    beat_data.last      = out_last;
    beat_push           = '0;
    beat_push[out_port] = out_valid;
  end

  // Every beat from its read until its push
  always_comb begin
    busy           = '0;
    busy[run_port] = run;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((fetch_valid && (fetch_port == PORT_W'(p))) || (out_valid && (out_port == PORT_W'(p)))) begin
        busy[p] = 1'b1;
      end
    end
  end

endmodule
