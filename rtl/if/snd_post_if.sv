// =============================================================================
// snd_post_if.sv
// Released posted TLPs and posted buffer read port
// =============================================================================

interface snd_post_if;
  import snd_pkg::*;

  // Descriptor, one per released TLP in arrival order
  logic                  valid;
  logic                  ready;
  logic [ TLP_HDR_W-1:0] hdr;
  logic [PRX_HALF_W-1:0] base;

  // Buffer read, data two cycles after the request
  logic                  rd_en;
  logic [PRX_HALF_W-1:0] rd_half;
  logic [MEM_DATA_W-1:0] rd_data;

  // Oldest released TLP has left the buffer
  logic                  free;

  modport src(
      output valid,
      output hdr,
      output base,
      input ready,
      input rd_en,
      input rd_half,
      output rd_data,
      input free
  );
  modport dst(
      input valid,
      input hdr,
      input base,
      output ready,
      output rd_en,
      output rd_half,
      input rd_data,
      output free
  );
endinterface
