=====================================
Sanderling-RC Unit Layouts
=====================================

1. Layout Flow
==============

The synthesized block has about 274,000 cells and 40 SRAM macros, which is
more than one layout run of the OpenROAD flow can take here, so ``make pnr``
takes the block through the stock flow unit by unit. Every unit runs from
one configuration (``syn/pnr/config.mk``, which includes the synthesis
configuration) and the synthesis constraints (``syn/snd_rc.sdc``). These
give an 80 MHz clock, separate minimum and maximum delays on every input and
output, and the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners with
a hold margin of 0.2 ns, or 0.4 ns in a unit with SRAM macros, because
the routed hold slack at the macro data pins came out up to 0.34 ns below
the estimate after global routing. A logic port gets 4.0 ns of maximum delay and
0.5 ns of minimum delay. An input wired straight to a flop of its source
(the configuration fields and timer tick of the register file, and the
retired-write count of the posted-write path, listed per unit in the
configuration) gets a maximum input delay of 1.5 ns, the delay of a register
output and a wire across the die. The make variable ``UNIT`` selects one unit.
Without it, every unit runs, smallest first, and ``syn/pnr_check.py`` checks
the reports.

Each run takes its unit through synthesis, floorplan, placement, clock tree
synthesis, global and detailed routing and the final report, with the
flow's own timing repair after placement, after the clock tree and after
global routing. The repair may insert as many buffers as the unit has
instances, because every SRAM input pin carries the macro's hold
requirement.

Units with interface ports run inside a wrapper under ``syn/pnr/`` that
instantiates the interfaces and the unit and brings every interface signal
out as a flat port. The host address decoder holds the request fields in its
own flops, so only its configuration ports reach its outputs without a flop.

A unit passes when ``syn/pnr_check.py`` finds every report and section it
reads, parses every line of them, and finds no unrouted net, no router DRC
violation and no negative setup or hold slack at either corner. The route
log must end with the same violation count as the DRC report.

2. Floorplan
============

A unit without macros gets a square die. Its core is sized for 40 %
utilization of the synthesized cell area, unless that leaves less than
2.4 um of die edge per pin, in which case the die is sized by the pin count.
Pins are placed on all four edges with at least three routing tracks between
them. The register file and the containment unit are sized by their pins.

A unit with macros gets a floorplan from its macro count. The macros sit in
two rows along the top and bottom of the core, the top row with its pin edge
down and the bottom row mirrored, so that every pin edge faces the
standard-cell band between the rows. The band height is given per unit in
the configuration. The pins of such a unit are placed on the left and right
edges beside the band only, because only Metal5 crosses a macro and the
channels beside the macro rows are too narrow for the pin nets.

The floorplan values are given in the following table.

=========================  =============================
Item                       Value
=========================  =============================
Core to die edge           20 um
Die edge per pin           2.4 um or more
Macro halo                 20 um
Macro to core edge         10 um
Gap between macro columns  20 um
Power ring                 TopMetal1 and TopMetal2, 5 um
Core stripes               TopMetal1 and TopMetal2, 2.2 um at 75.6 um
Macro stripes              Metal5, 2.2 um at 15 um
=========================  =============================

Each macro has its own power grid. Its supply pins (``VDD!``, ``VDDARRAY!``
and ``VSS!``) are vertical Metal4 straps, which horizontal Metal5 stripes
cross and join to the TopMetal1 stripes of the core grid. ``VDD!`` and
``VDDARRAY!`` both connect to the core supply.

3. Units
========

Every unit of the block is below 40,000 cells, so every unit runs whole at
its full parameters and none runs at reduced sizes. The host bridge (about
70,000 cells) and the upstream DMA bridge (about 88,000 cells) are past that
limit and run as their sub-units, each with its own ports as the layout
boundary. The glue logic of these two bridges (the port arbiters, response
multiplexers and FIFOs in the bridge modules themselves, about 2,200 and
1,600 cells) is not laid out alone.

The units are given in the following table. The cell counts are those of
the unit's instance in the whole block after ``make synth``, summed over its
sub-modules.

=============  ===================  ==========  ======  ============
Unit           Module               Run as      Cells   SRAM macros
=============  ===================  ==========  ======  ============
dma_rd         snd_dma_rd           sub-unit       962  8 of 512x32
host_np        snd_host_np          sub-unit     1,293  none
host_resp      snd_host_resp        sub-unit     1,437  none
host_decode    snd_host_decode      sub-unit     1,909  none
dma_cplgen     snd_dma_cplgen       sub-unit     2,131  none
dma_post       snd_dma_post         sub-unit     2,344  none
cont           snd_containment      whole        3,985  none
host_wq        snd_host_wq          sub-unit     4,510  none
regs           snd_regs             whole        6,313  none
dma_wr         snd_dma_wr           sub-unit     7,653  none
dma_cplout     snd_dma_cplout       sub-unit     8,603  none
rx             snd_rx_check         whole       10,844  8 of 64x32
host_rd        snd_host_rd          sub-unit    15,148  none
sched          snd_ds_sched         whole       19,954  4 of 64x32
host_wr        snd_host_wr          sub-unit    21,234  none
tracker        snd_cpl_tracker      whole       22,405  4 of 256x32
dma_rdq        snd_dma_rdq          sub-unit    26,684  none
=============  ===================  ==========  ======  ============

The per-port units rx, sched and tracker run with ``PORT`` set to 0, and
their port 1 instances differ only in that parameter. The per-port DMA and
host sub-units have no port parameter, so one run stands for both of their
instances.

4. Results
==========

The results were measured by ``make pnr`` with two cores per run and read by
``syn/pnr_check.py``. Every unit ran at its full size, and none ran at
reduced parameters. Cells are the placed standard cells without fill and
decap cells, including the buffers that the timing repair inserted.
Utilization is the cell and macro area over the core area. Slack is the
worst slack in ns, and runtime is the sum of the flow's stage times. The
runs are given in the following table.

=============  =======  ======  ======  ======  =====  ======  ======  ======  ======  ===  ========  ======  =======
Unit           Attempt  Cells   Macros  Core    Util   Setup   Hold    Setup   Hold    DRC  Unrouted  Result  Runtime
                                        (mm2)   (%)    slow    slow    fast    fast                            (min)
=============  =======  ======  ======  ======  =====  ======  ======  ======  ======  ===  ========  ======  =======
dma_post       1         3,651       0   0.119   51.6   0.524   0.315   2.784   0.184    0         0  pass       31.1
dma_rd         2         6,099       8   2.410   53.6   0.062  -0.142   2.647  -0.076    0         0  fail       40.4
regs           1         9,499       0   0.382   37.4   1.290   0.381   3.098   0.194    0         0  pass       71.6
dma_cplout     1        16,052       0   0.628   53.4   1.126   0.393   3.002   0.173    0         0  pass       75.2
=============  =======  ======  ======  ======  =====  ======  ======  ======  ======  ===  ========  ======  =======

Four more runs ended without final reports, so ``syn/pnr_check.py`` fails
them for the missing report. Their best figures are given in the following
table, with slack from static timing of the flow's own database at the
stage named.

=============  =======  ==============================================  ======  ======  ======  ======
Unit           Attempt  End of the run                                  Setup   Hold    Setup   Hold
                                                                        slow    slow    fast    fast
=============  =======  ==============================================  ======  ======  ======  ======
dma_rd         1        global route failed on congestion (GRT-0232)    -0.391   0.199   2.318   0.198
host_decode    1        stopped in detailed route, 955 violations       -2.147   0.913   1.605   0.905
cont           1        in detailed route when this table was written    1.175   0.376   5.258   0.203
sched          1        in detailed route when this table was written   -1.115   0.214   2.040   0.203
=============  =======  ==============================================  ======  ======  ======  ======

The dma_rd figure of attempt 1 is after clock tree synthesis, and the other
three are after global routing. The host_decode run was stopped by hand in
its third detailed-route iteration. The units dma_cplgen, host_np,
host_resp, host_wq, dma_wr, rx, host_rd, host_wr, tracker and dma_rdq were
not run.

The hold misses at the SRAM input pins that ``make synth`` reports before
the clock tree are repaired at clock tree synthesis of each macro unit, and
the hold slack in the table covers those pins.

5. Known Issues
===============

The following misses remain. Each is given with its best figure.

* host_decode missed setup by 2.147 ns at the slow corner, because the
  window compare, the first-hit select of the window offset and the 52-bit
  address add were in series between ports that each keep 4.0 ns. The
  decoder now translates every window in parallel with its compare. That
  change came after this run, and host_decode has not been laid out again.
* sched misses setup by 1.115 ns at the slow corner on ``cpl_ready``, which
  is a combinational function of the posted queue head, the posted credit
  check and the arbiter. An RTL change that takes the credit check off that
  output is proposed.
* dma_rd meets setup by only 0.062 ns on ``stage_rd_data``, which leaves an
  SRAM macro (6.7 ns read access at the slow corner) with no flop before the
  port, and misses hold after routing by 0.142 ns (slow) and 0.076 ns (fast)
  on two SRAM data pins. The hold repair after global routing met the 0.2 ns
  margin there, so the miss comes from the detailed-route parasitics. A
  register on the staging read data is proposed for the setup margin.
* Every port of a unit is timed against the ideal clock edge while its flops
  sit behind 1.2 to 1.3 ns of clock tree, so a port-to-flop budget is tighter
  in these runs than inside the block.
* dma_rd attempt 1 stopped in global routing on congestion near the right
  edge of the cell band. Attempt 2 placed the pins beside the band only and
  raised the band from 200 um to 400 um, and it routed with no violation.
