// =============================================================================
// snd_gate_sram_monitor.sv
// Same-address write and read on netlist SRAM macros
// =============================================================================

`timescale 1ns / 10ps

// The PDK macro models return the old word when port A writes the line that
// port B reads in the same cycle. The macro does not promise that, so such a
// read is made X here, column by column, and the test fails where the design
// uses the word.
module snd_gate_sram_monitor;

  localparam int RAMS = 15;
  localparam int COLS = 8;

  // Netlist instances of snd_ram_2p with macros
  logic [RAMS*COLS-1:0] collide;

  snd_gate_sram_watch u_port0_ring0 (
      .wr_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[0].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[0].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[0].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[0].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[0].u_ram .rd_addr),
      .collide(collide[0*COLS+:COLS])
  );

  snd_gate_sram_watch u_port0_ring1 (
      .wr_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[1].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[1].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[1].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[1].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[1].u_ram .rd_addr),
      .collide(collide[1*COLS+:COLS])
  );

  snd_gate_sram_watch u_port0_ring2 (
      .wr_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[2].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[2].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[2].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[2].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[2].u_ram .rd_addr),
      .collide(collide[2*COLS+:COLS])
  );

  snd_gate_sram_watch u_port0_ring3 (
      .wr_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[3].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[3].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[3].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[3].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[3].u_ram .rd_addr),
      .collide(collide[3*COLS+:COLS])
  );

  snd_gate_sram_watch u_port0_pq (
      .wr_en  (snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.wr_en),
      .wr_mask(snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.wr_mask),
      .wr_addr(snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.wr_addr),
      .rd_en  (snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.rd_en),
      .rd_addr(snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.rd_addr),
      .collide(collide[4*COLS+:COLS])
  );

  snd_gate_sram_watch u_port0_post_even (
      .wr_en  (snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.wr_en),
      .wr_mask(snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.wr_mask),
      .wr_addr(snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.wr_addr),
      .rd_en  (snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.rd_en),
      .rd_addr(snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.rd_addr),
      .collide(collide[5*COLS+:COLS])
  );

  snd_gate_sram_watch u_port0_post_odd (
      .wr_en  (snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.wr_en),
      .wr_mask(snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.wr_mask),
      .wr_addr(snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.wr_addr),
      .rd_en  (snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.rd_en),
      .rd_addr(snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.rd_addr),
      .collide(collide[6*COLS+:COLS])
  );

  snd_gate_sram_watch u_port1_ring0 (
      .wr_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[0].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[0].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[0].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[0].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[0].u_ram .rd_addr),
      .collide(collide[7*COLS+:COLS])
  );

  snd_gate_sram_watch u_port1_ring1 (
      .wr_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[1].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[1].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[1].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[1].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[1].u_ram .rd_addr),
      .collide(collide[8*COLS+:COLS])
  );

  snd_gate_sram_watch u_port1_ring2 (
      .wr_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[2].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[2].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[2].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[2].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[2].u_ram .rd_addr),
      .collide(collide[9*COLS+:COLS])
  );

  snd_gate_sram_watch u_port1_ring3 (
      .wr_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[3].u_ram .wr_en),
      .wr_mask(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[3].u_ram .wr_mask),
      .wr_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[3].u_ram .wr_addr),
      .rd_en  (snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[3].u_ram .rd_en),
      .rd_addr(snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[3].u_ram .rd_addr),
      .collide(collide[10*COLS+:COLS])
  );

  snd_gate_sram_watch u_port1_pq (
      .wr_en  (snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.wr_en),
      .wr_mask(snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.wr_mask),
      .wr_addr(snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.wr_addr),
      .rd_en  (snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.rd_en),
      .rd_addr(snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.rd_addr),
      .collide(collide[11*COLS+:COLS])
  );

  snd_gate_sram_watch u_port1_post_even (
      .wr_en  (snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.wr_en),
      .wr_mask(snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.wr_mask),
      .wr_addr(snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.wr_addr),
      .rd_en  (snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.rd_en),
      .rd_addr(snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.rd_addr),
      .collide(collide[12*COLS+:COLS])
  );

  snd_gate_sram_watch u_port1_post_odd (
      .wr_en  (snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.wr_en),
      .wr_mask(snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.wr_mask),
      .wr_addr(snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.wr_addr),
      .rd_en  (snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.rd_en),
      .rd_addr(snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.rd_addr),
      .collide(collide[13*COLS+:COLS])
  );

  snd_gate_sram_watch u_dma_staging (
      .wr_en  (snd_rc_top.u_us_dma.u_rd.u_staging.wr_en),
      .wr_mask(snd_rc_top.u_us_dma.u_rd.u_staging.wr_mask),
      .wr_addr(snd_rc_top.u_us_dma.u_rd.u_staging.wr_addr),
      .rd_en  (snd_rc_top.u_us_dma.u_rd.u_staging.rd_en),
      .rd_addr(snd_rc_top.u_us_dma.u_rd.u_staging.rd_addr),
      .collide(collide[14*COLS+:COLS])
  );

  string name[RAMS];

  initial begin
    name = '{
        "port 0 completion ring 0",
        "port 0 completion ring 1",
        "port 0 completion ring 2",
        "port 0 completion ring 3",
        "port 0 posted queue data",
        "port 0 RX posted buffer even",
        "port 0 RX posted buffer odd",
        "port 1 completion ring 0",
        "port 1 completion ring 1",
        "port 1 completion ring 2",
        "port 1 completion ring 3",
        "port 1 posted queue data",
        "port 1 RX posted buffer even",
        "port 1 RX posted buffer odd",
        "DMA read staging"
    };
  end

  // ---------------------------------------------------------------------------
  // Count, sampled mid-cycle where the macro inputs have settled
  // ---------------------------------------------------------------------------
  // Out of reset only, where an unknown enable also counts
  int                   cycles;
  int                   collisions[RAMS];
  logic [RAMS*COLS-1:0] hit;

  initial begin
    cycles = 0;
    hit    = '0;
    for (int i = 0; i < RAMS; i++) collisions[i] = 0;
  end

  always @(negedge snd_rc_top.clk) begin
    hit = '0;
    if (snd_rc_top.rst_n === 1'b1) begin
      cycles++;
      for (int i = 0; i < RAMS; i++) begin
        for (int col = 0; col < COLS; col++) hit[i*COLS+col] = collide[i*COLS+col] !== 1'b0;
        if (|hit[i*COLS+:COLS]) begin
          collisions[i]++;
          if (collisions[i] <= 5)
            $display("SRAM collision at %0t: %s, columns %b", $time, name[i], hit[i*COLS+:COLS]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read word made X after the edge that took it
  // ---------------------------------------------------------------------------
  always @(posedge snd_rc_top.clk) begin
    #1;
    if (hit[0*COLS+0])
      snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[0].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[1*COLS+0])
      snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[1].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[2*COLS+0])
      snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[2].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[3*COLS+0])
      snd_rc_top.\g_port[0].u_cpl_tracker .u_ring.\g_col[3].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[4*COLS+0])
      snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[0].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[4*COLS+1])
      snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[1].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[4*COLS+2])
      snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[2].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[4*COLS+3])
      snd_rc_top.\g_port[0].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[3].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[5*COLS+0])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[0].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[5*COLS+1])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[1].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[5*COLS+2])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[2].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[5*COLS+3])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[3].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[6*COLS+0])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[0].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[6*COLS+1])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[1].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[6*COLS+2])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[2].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[6*COLS+3])
      snd_rc_top.\g_port[0].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[3].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[7*COLS+0])
      snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[0].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[8*COLS+0])
      snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[1].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[9*COLS+0])
      snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[2].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[10*COLS+0])
      snd_rc_top.\g_port[1].u_cpl_tracker .u_ring.\g_col[3].u_ram .\g_macro.g_col[0].g_d256.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[11*COLS+0])
      snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[0].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[11*COLS+1])
      snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[1].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[11*COLS+2])
      snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[2].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[11*COLS+3])
      snd_rc_top.\g_port[1].u_ds_sched .u_pq.u_data_ram.\g_macro.g_col[3].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[12*COLS+0])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[0].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[12*COLS+1])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[1].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[12*COLS+2])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[2].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[12*COLS+3])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_even_bank.\g_macro.g_col[3].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[13*COLS+0])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[0].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[13*COLS+1])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[1].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[13*COLS+2])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[2].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[13*COLS+3])
      snd_rc_top.\g_port[1].u_rx_check .u_post_buf.u_odd_bank.\g_macro.g_col[3].g_d64.u_sram .i_SRAM_2P_behavioral.dr_b_r = 'x;
    if (hit[14*COLS+0])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[0].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[14*COLS+1])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[1].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[14*COLS+2])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[2].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[14*COLS+3])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[3].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[14*COLS+4])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[4].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[14*COLS+5])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[5].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[14*COLS+6])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[6].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
    if (hit[14*COLS+7])
      snd_rc_top.u_us_dma.u_rd.u_staging.\g_macro.g_col[7].g_d512.u_sram .i_SRAM_2P_behavioral_bm_bist.dr_b_r = 'x;
  end

  final begin
    int total;
    total = 0;
    for (int i = 0; i < RAMS; i++) begin
      total += collisions[i];
      if (collisions[i] != 0) $display("SRAM monitor: %s, %0d collisions", name[i], collisions[i]);
    end
    $display("SRAM monitor: %0d RAMs watched over %0d cycles, %0d same-address write and read cycles", RAMS,
             cycles, total);
  end

endmodule
