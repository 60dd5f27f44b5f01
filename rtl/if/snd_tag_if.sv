// =============================================================================
// snd_tag_if.sv
// Tag allocation, release and completion ring read
// =============================================================================

interface snd_tag_if;
  import snd_pkg::*;

  // Allocation, tag is the free list head and valid with ready
  logic                          alloc_valid;
  logic                          alloc_ready;
  logic        [      TAG_W-1:0] alloc_tag;
  logic                          alloc_cfg;
  logic                          alloc_write;
  logic                          alloc_vid;
  logic        [   RT_IDX_W-1:0] alloc_entry;
  logic        [RING_LINE_W-1:0] alloc_line;
  logic        [MRD_BYTES_W-1:0] alloc_bytes;
  logic        [            6:0] alloc_lower;

  // Release in fence order, never stalled
  logic                          rel_valid;
  logic        [   RT_IDX_W-1:0] rel_entry;
  logic                          rel_write;
  rel_status_e                   rel_status;
  logic                          rel_last;
  logic        [RING_LINE_W-1:0] rel_line;
  logic        [RING_SPAN_W-1:0] rel_lines;

  // Completion ring read, data one cycle after the request
  logic                          ring_rd_en;
  logic        [RING_LINE_W-1:0] ring_rd_line;
  logic        [ TLP_DATA_W-1:0] ring_rd_data;

  // Tags in flight
  logic                          busy;

  modport host(
      output alloc_valid,
      input alloc_ready,
      input alloc_tag,
      output alloc_cfg,
      output alloc_write,
      output alloc_vid,
      output alloc_entry,
      output alloc_line,
      output alloc_bytes,
      output alloc_lower,
      input rel_valid,
      input rel_entry,
      input rel_write,
      input rel_status,
      input rel_last,
      input rel_line,
      input rel_lines,
      output ring_rd_en,
      output ring_rd_line,
      input ring_rd_data,
      input busy
  );
  modport trk(
      input alloc_valid,
      output alloc_ready,
      output alloc_tag,
      input alloc_cfg,
      input alloc_write,
      input alloc_vid,
      input alloc_entry,
      input alloc_line,
      input alloc_bytes,
      input alloc_lower,
      output rel_valid,
      output rel_entry,
      output rel_write,
      output rel_status,
      output rel_last,
      output rel_line,
      output rel_lines,
      input ring_rd_en,
      input ring_rd_line,
      output ring_rd_data,
      output busy
  );
endinterface
