// =============================================================================
// snd_host_wq.sv
// Write-order queue, CfgWr issue and B head of one port
// =============================================================================

module snd_host_wq
  import snd_pkg::*;
  import snd_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Port state and modes
    input logic                   cut,
    input logic                   resp_ones,
    input logic [CRS_RETRY_W-1:0] crs_retry,
    input logic                   tick,

    // Allocation at AW decode
    input  logic                 alloc_valid,
    input  logic [HOST_ID_W-1:0] alloc_id,
    input  logic                 alloc_cfg,
    input  logic                 alloc_type1,
    input  logic [         27:2] alloc_ecam,
    output logic                 alloc_ready,
    output logic [ WQ_IDX_W-1:0] alloc_idx,

    // ID lookup
    input  logic [HOST_ID_W-1:0] query_id,
    output logic                 id_hit,

    // Progress from the W path
    input  logic                wdone_valid,
    input  logic [WQ_IDX_W-1:0] wdone_idx,
    input  logic                pdone_a_valid,
    input  logic [WQ_IDX_W-1:0] pdone_a_idx,
    input  logic                pdone_b_valid,
    input  logic [WQ_IDX_W-1:0] pdone_b_idx,
    input  logic                cfgwr_valid,
    input  logic [WQ_IDX_W-1:0] cfgwr_idx,
    input  logic [        31:0] cfgwr_data,
    input  logic [         3:0] cfgwr_be,
    output logic                cfgwr_ready,

    // CfgWr completion release
    input logic                       rel_valid,
    input logic        [WQ_IDX_W-1:0] rel_entry,
    input rel_status_e                rel_status,

    // CfgWr toward the tag pool and NP queue
    output logic    np_valid,
    output np_req_t np_req,
    input  logic    np_grant,

    // B head
    output logic                 b_valid,
    output logic [HOST_ID_W-1:0] b_id,
    output logic [          1:0] b_resp,
    input  logic                 b_take,

    // Sticky contained marks, read by the W path at send time
    output logic [WQ_DEPTH-1:0] contained,
    output logic                empty
);

  localparam int PTR_W = WQ_IDX_W + 1;

  // ===========================================================================
  // Entries
  // ===========================================================================
  logic [HOST_ID_W-1:0] wq_id      [WQ_DEPTH];
  logic [         27:2] wq_ecam    [WQ_DEPTH];
  logic [         31:0] wq_data    [WQ_DEPTH];
  logic [          3:0] wq_be      [WQ_DEPTH];
  cst_e                 wq_st      [WQ_DEPTH];
  logic [ WQ_DEPTH-1:0] wq_cfg;
  logic [ WQ_DEPTH-1:0] wq_type1;
  logic [ WQ_DEPTH-1:0] wq_done;
  logic [ WQ_DEPTH-1:0] wq_wdone;
  logic [ WQ_DEPTH-1:0] wq_cont;
  logic [ WQ_DEPTH-1:0] wq_passed;
  logic [ WQ_DEPTH-1:0] wq_live;

  logic [    PTR_W-1:0] count;
  logic [    PTR_W-1:0] tail_q;
  logic [    PTR_W-1:0] head_q;
  logic [ WQ_IDX_W-1:0] h;
  logic                 alloc_fire;

  assign count       = tail_q - head_q;
  assign empty       = (count == '0);
  assign alloc_ready = (count != PTR_W'($unsigned(WQ_DEPTH)));
  assign alloc_idx   = tail_q[WQ_IDX_W-1:0];
  assign alloc_fire  = alloc_valid && alloc_ready;
  assign h           = head_q[WQ_IDX_W-1:0];
  assign contained   = wq_cont;

  always_comb begin
    for (int i = 0; i < WQ_DEPTH; i++) begin
      logic [WQ_IDX_W-1:0] offset;
      offset     = WQ_IDX_W'($unsigned(i)) - h;
      wq_live[i] = ({1'b0, offset} < count);
    end
  end

  always_comb begin
    id_hit = 1'b0;
    for (int i = 0; i < WQ_DEPTH; i++) begin
      if (wq_live[i] && (wq_id[i] == query_id)) begin
        id_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      wq_id[alloc_idx]   <= alloc_id;
      wq_ecam[alloc_idx] <= alloc_ecam;
    end
    if (cfgwr_valid) begin
      wq_data[cfgwr_idx] <= cfgwr_data;
      wq_be[cfgwr_idx]   <= cfgwr_be;
    end
  end

  // ===========================================================================
  // CfgWr issue, first sends in order, then CRS retries of the head
  // ===========================================================================
  logic                   cfg_fifo_head;
  logic                   cfg_fifo_valid;
  logic [   WQ_IDX_W-1:0] cfg_fifo_idx;
  logic                   cfg_fifo_pop;
  logic                   crs_seen;
  logic                   crs_again;
  logic [CRS_RETRY_W-1:0] crs_count_q;
  logic                   crs_wait_q;
  logic                   crs_due_q;
  logic                   rty_sel;
  logic [   WQ_IDX_W-1:0] np_idx;

  // The mark is read by index, which is safe because a contained entry keeps
  // its slot until it has left the issue queue
  assign cfg_fifo_valid = cfg_fifo_head && !wq_cont[cfg_fifo_idx];

  snd_host_fifo #(
      .WIDTH(WQ_IDX_W),
      .DEPTH(WQ_DEPTH)
  ) u_cfg_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cfgwr_valid),
      .in_ready (cfgwr_ready),
      .in_data  (cfgwr_idx),
      .out_valid(cfg_fifo_head),
      .out_ready(cfg_fifo_pop),
      .out_data (cfg_fifo_idx)
  );

  // A contained port or entry drops its unsent CfgWr
  assign cfg_fifo_pop = cfg_fifo_head && (cut || wq_cont[cfg_fifo_idx] || (np_grant && !rty_sel));

  assign crs_seen     = !empty && !cut && !wq_cont[h] && wq_cfg[h] && wq_done[h] && (wq_st[h] == ST_CRS);
  assign crs_again    = (crs_count_q < crs_retry);
  assign rty_sel      = crs_due_q;
  assign np_idx       = rty_sel ? h : cfg_fifo_idx;
  assign np_valid     = !cut && (crs_due_q || cfg_fifo_valid);

  always_comb begin
    np_req         = '0;
    np_req.kind    = NP_CFGWR;
    np_req.type1   = wq_type1[np_idx];
    np_req.dw_addr = {36'd0, wq_ecam[np_idx]};
    np_req.len     = 10'd1;
    np_req.fbe     = wq_be[np_idx];
    np_req.data    = wq_data[np_idx];
    np_req.entry   = np_idx;
    np_req.bytes   = MRD_BYTES_W'(4);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || b_take || cut) begin
      crs_count_q <= '0;
      crs_wait_q  <= 1'b0;
      crs_due_q   <= 1'b0;
    end else begin
      if (crs_seen && crs_again) begin
        crs_count_q <= crs_count_q + 1'b1;
        crs_wait_q  <= 1'b1;
      end else if (crs_wait_q && tick) begin
        crs_wait_q <= 1'b0;
        crs_due_q  <= 1'b1;
      end
      if (np_grant && rty_sel) begin
        crs_due_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // B head
  // ===========================================================================
  logic head_cont;
  logic head_ready;

  // A contained entry is answered only when the W path and the issue queue
  // hold nothing more of it, because its slot may be reused right after
  assign head_cont  = cut || wq_cont[h];
  assign head_ready = head_cont ? (wq_wdone[h] && wq_passed[h]) : (wq_done[h] && (wq_st[h] != ST_CRS));
  assign b_id       = wq_id[h];
  assign b_valid    = !empty && head_ready;

  always_comb begin
    if (head_cont) begin
      b_resp = resp_ones ? AXI_OKAY : AXI_SLVERR;
    end else if (wq_st[h] == ST_ERR) begin
      b_resp = AXI_SLVERR;
    end else begin
      b_resp = AXI_OKAY;
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================
  function automatic cst_e rel_cst(input rel_status_e status);
    case (status)
      REL_OK:      return ST_OK;
      REL_UR:      return ST_UR;
      REL_CRS:     return ST_CRS;
      REL_CA:      return ST_ERR;
      REL_POISON:  return ST_ERR;
      REL_TIMEOUT: return ST_ERR;
      default:     return ST_ERR;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q    <= '0;
      head_q    <= '0;
      wq_cfg    <= '0;
      wq_type1  <= '0;
      wq_done   <= '0;
      wq_wdone  <= '0;
      wq_cont   <= '0;
      wq_passed <= '0;
      for (int i = 0; i < WQ_DEPTH; i++) begin
        wq_st[i] <= ST_OK;
      end
    end else begin
      if (alloc_fire) begin
        tail_q              <= tail_q + 1'b1;
        wq_cfg[alloc_idx]   <= alloc_cfg;
        wq_type1[alloc_idx] <= alloc_type1;
      end
      if (b_take) begin
        head_q <= head_q + 1'b1;
      end

      for (int i = 0; i < WQ_DEPTH; i++) begin
        if (alloc_fire && (alloc_idx == WQ_IDX_W'($unsigned(i)))) begin
          wq_done[i]   <= 1'b0;
          wq_wdone[i]  <= 1'b0;
          wq_cont[i]   <= 1'b0;
          wq_passed[i] <= 1'b0;
          wq_st[i]     <= ST_OK;
        end else begin
          if (cut && wq_live[i]) begin
            wq_cont[i] <= 1'b1;
          end
          if (wdone_valid && (wdone_idx == WQ_IDX_W'($unsigned(i)))) begin
            wq_wdone[i] <= 1'b1;
          end
          if ((pdone_a_valid && (pdone_a_idx == WQ_IDX_W'($unsigned(
                  i
              )))) || (pdone_b_valid && (pdone_b_idx == WQ_IDX_W'($unsigned(
                  i
              ))))) begin
            wq_done[i]   <= 1'b1;
            wq_passed[i] <= 1'b1;
          end
          if (cfg_fifo_pop && (cfg_fifo_idx == WQ_IDX_W'($unsigned(i)))) begin
            wq_passed[i] <= 1'b1;
          end
          // Only a live entry that containment has not answered takes a release
          if (rel_valid && !cut && wq_live[i] && !wq_cont[i] && (rel_entry == WQ_IDX_W'($unsigned(i)))) begin
            wq_done[i] <= 1'b1;
            wq_st[i]   <= rel_cst(rel_status);
          end
        end
      end

      // CRS at the head, re-issued later or finished as UR
      if (crs_seen) begin
        if (crs_again) begin
          wq_done[h] <= 1'b0;
        end else begin
          wq_st[h] <= ST_UR;
        end
      end
    end
  end

endmodule
