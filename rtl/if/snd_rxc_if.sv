// =============================================================================
// snd_rxc_if.sv
// Checked completion stream from receive checker to tracker
// =============================================================================

interface snd_rxc_if;
  import snd_pkg::*;

  // Beats, no backpressure
  logic                  valid;
  logic                  sop;
  logic                  eop;
  logic [ TLP_HDR_W-1:0] hdr;
  logic [TLP_DATA_W-1:0] data;
  logic [TLP_KEEP_W-1:0] keep;

  // Verdict, valid with eop
  logic                  bad;
  logic                  poison;
  logic [     SEQ_W-1:0] stamp;
  logic                  no_wait;

  // Any TLP of the port in progress on RX
  logic                  busy;

  modport src(
      output valid,
      output sop,
      output eop,
      output hdr,
      output data,
      output keep,
      output bad,
      output poison,
      output stamp,
      output no_wait,
      output busy
  );
  modport dst(
      input valid,
      input sop,
      input eop,
      input hdr,
      input data,
      input keep,
      input bad,
      input poison,
      input stamp,
      input no_wait,
      input busy
  );
endinterface
