==========================
Sanderling-RC Unit Layouts
==========================

1. Layout Flow
==============

The synthesized block has 281,479 cells and 40 SRAM macros (``make synth``),
which is more than one layout run of the OpenROAD flow can take here, so
``make pnr`` takes the block through the stock flow unit by unit. Every unit
runs from one configuration (``syn/pnr/config.mk``, which includes the
synthesis configuration) and the synthesis constraints (``syn/snd_rc.sdc``).
These give an 80 MHz clock, separate minimum and maximum delays on every
input and output, and the slow (1.08 V, 125 C) and fast (1.32 V, -40 C)
corners. A logic port gets 4.0 ns of maximum delay and 0.5 ns of minimum
delay. An input wired straight to a flop of its source, or through one gate,
gets a maximum input delay of 1.5 ns, the delay of a register output and a
wire across the die. These register inputs are listed per unit in the
configuration. They are the configuration fields and timer tick of the
register file, the retired-write count of the posted-write path, the flush
of the containment unit, and the request and completion headers of the
receive checker. The make variable ``UNIT`` selects one unit. Without it,
every unit runs, smallest first, and ``syn/pnr_check.py`` checks the
reports.

Each run takes its unit through synthesis, floorplan, placement, clock tree
synthesis, global and detailed routing and the final report, with the
flow's own timing repair after placement, after the clock tree and after
global routing. The repair settings are given in the following table.

==============================  ===========================================
Setting                         Value
==============================  ===========================================
Setup margin                    0.3 ns
Hold margin                     0.2 ns
Extra hold margin, macro pins   0.2 ns (units with SRAM macros)
Buffers the repair may insert   as many as the unit has instances
Global routing capacity held    Metal2 50 %, Metal3 35 %, Metal4 and
                                Metal5 20 %
==============================  ===========================================

Setup is repaired to 0.3 ns above zero, because the slack after global
routing came out up to 0.3 ns below the estimate after placement. The routed
hold slack at the macro data pins came out up to 0.34 ns below the estimate
after global routing, so the repair raises the hold uncertainty at the macro
clock pins by 0.2 ns and restores it afterwards (``syn/pnr/repair.tcl``).
Every other endpoint keeps the 0.2 ns margin, so the delay cells in front of
the flops stay as short as the constraints allow. The repair may insert as
many buffers as the unit has instances, because every SRAM input pin carries
the macro's hold requirement. Global routing keeps part of Metal2 and Metal3
free for the pin access of the standard cells (``syn/pnr/fastroute.tcl``),
so the long nets move up to Metal4 and Metal5. With the platform's 5 % on
every layer, the routes stayed almost entirely on Metal2 and Metal3 and
detailed routing began with up to 27,600 spacing violations and shorts.

Units with interface ports run inside a wrapper under ``syn/pnr/`` that
instantiates the interfaces and the unit and brings every interface signal
out as a flat port. The host address decoder holds the request fields in its
own flops, so only its configuration ports reach its outputs without a flop.

A unit passes when ``syn/pnr_check.py`` finds every report and section it
reads, parses every line of them, and finds no unrouted net, no router DRC
violation and no negative setup or hold slack at either corner. The route
log must end with the same violation count as the DRC report.

The worst setup slack in ns of the paths that enter and leave each unit
through its ports, taken over both instances of a per-port unit, is given in
the following table as ``make synth`` measured it at the slow corner on the
whole block before placement.

===========  ==========  ===========
Unit         Slack in    Slack out
===========  ==========  ===========
dma_rd       5.777       5.777
host_np      4.760       4.760
host_resp    2.348       2.348
host_decode  4.200       4.100
dma_cplgen   2.833       2.833
dma_post     3.981       3.818
cont         5.842       3.510
host_wq      5.105       4.990
regs         3.860       2.833
dma_wr       5.651       5.651
dma_cplout   3.336       4.851
rx           3.981       3.981
host_rd      4.021       4.021
sched        2.893       4.851
host_wr      4.816       4.165
tracker      3.510       2.348
dma_rdq      2.833       2.833
===========  ==========  ===========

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

Every unit that is laid out is below 40,000 cells, so each runs whole at
its full parameters and none runs at reduced sizes. The host bridge (about
76,000 cells) and the upstream DMA bridge (about 88,000 cells) are past that
limit and run as their sub-units, each with its own ports as the layout
boundary. The glue logic of these two bridges (the port arbiters, response
multiplexers and FIFOs in the bridge modules themselves, about 1,900 and
1,600 cells) is not laid out alone.

The units are given in the following table. The cell counts are those of
the unit's instance in the whole block after ``make synth``, summed over its
sub-modules.

===========  ===============  ========  ======  ===========
Unit         Module           Run as    Cells   SRAM macros
===========  ===============  ========  ======  ===========
dma_rd       snd_dma_rd       sub-unit  962     8 of 512x32
host_np      snd_host_np      sub-unit  1,293   none
host_resp    snd_host_resp    sub-unit  1,446   none
dma_cplgen   snd_dma_cplgen   sub-unit  2,260   none
dma_post     snd_dma_post     sub-unit  2,365   none
host_decode  snd_host_decode  sub-unit  3,273   none
cont         snd_containment  whole     3,982   none
host_wq      snd_host_wq      sub-unit  4,513   none
regs         snd_regs         whole     6,711   none
dma_wr       snd_dma_wr       sub-unit  7,638   none
dma_cplout   snd_dma_cplout   sub-unit  8,603   none
rx           snd_rx_check     whole     10,892  8 of 64x32
host_rd      snd_host_rd      sub-unit  16,940  none
sched        snd_ds_sched     whole     20,477  4 of 64x32
host_wr      snd_host_wr      sub-unit  20,921  none
tracker      snd_cpl_tracker  whole     22,119  4 of 256x32
dma_rdq      snd_dma_rdq      sub-unit  26,797  none
===========  ===============  ========  ======  ===========

The per-port units rx, sched and tracker run with ``PORT`` set to 0, and
their port 1 instances differ only in that parameter. The per-port DMA and
host sub-units have no port parameter, so one run stands for both of their
instances.

4. Results
==========

The results were measured by ``make pnr`` with two cores per run, several
runs side by side, and read by ``syn/pnr_check.py``. Every unit ran at its
full size, and none ran at reduced parameters. Cells are the placed
standard cells without fill and decap cells, including the buffers that the
timing repair inserted. Utilization is the cell and macro area over the core
area. Slack is the worst slack in ns, and runtime is the sum of the flow's
stage times. The runs with a final report are given in the following table.

===========  =======  ======  ======  =====  ====  =====  ======  =====  ======  ===  ========  ======  =======
Unit         Attempt  Cells   Macros  Core   Util  Setup  Hold    Setup  Hold    DRC  Unrouted  Result  Runtime
                                      (mm2)  (%)   slow   slow    fast   fast                           (min)
===========  =======  ======  ======  =====  ====  =====  ======  =====  ======  ===  ========  ======  =======
host_np      1        2,330   0       0.172  16.5  1.906  0.337   3.317  0.193   0    0         pass    25.3
host_resp    1        2,307   0       0.065  53.8  1.998  0.305   3.371  0.174   0    0         pass    35.8
dma_cplgen   1        3,378   0       0.221  20.6  0.716  0.275   2.826  0.187   0    0         pass    74.8
dma_post     1        3,651   0       0.119  51.6  0.524  0.315   2.784  0.184   0    0         pass    31.1
host_decode  2        3,871   0       0.163  23.9  1.474  0.445   4.671  0.218   0    0         pass    69.8
cont         2        7,075   0       2.036  4.1   1.408  0.531   5.507  0.187   0    0         pass    143.8
host_wq      1        7,601   0       0.290  53.5  1.459  0.275   3.143  0.186   0    0         pass    61.7
regs         1        9,499   0       0.382  37.4  1.290  0.381   3.098  0.194   0    0         pass    71.6
dma_wr       1        11,742  0       0.381  50.1  2.010  0.306   3.322  0.180   0    0         pass    148.2
dma_cplout   1        16,052  0       0.628  53.4  1.126  0.393   3.002  0.173   0    0         pass    75.2
dma_rd       2        6,099   8       2.410  53.6  0.062  -0.142  2.647  -0.076  0    0         fail    40.4
dma_rd       3        6,568   8       2.410  53.9  0.098  0.403   2.567  0.174   0    0         pass    64.3
host_rd      3        23,210  0       0.759  50.6  1.127  0.517   3.022  0.188   0    0         pass    183.8
host_wr      3        35,181  0       1.317  51.8  0.975  0.584   2.925  0.183   0    0         pass    200.3
sched        3        36,613  4       1.394  66.2  1.115  0.343   2.975  0.174   0    0         pass    198.8
dma_rdq      3        32,181  0       1.258  47.6  0.876  0.576   3.336  0.176   0    0         pass    219.3
tracker      3        30,729  4       1.344  64.1  0.463  0.396   5.617  0.173   0    0         pass    238.2
===========  =======  ======  ======  =====  ====  =====  ======  =====  ======  ===  ========  ======  =======

Every run of the table used the RTL of this revision for its unit. The
runs differ in their configuration. Attempt 3 of host_rd, host_wr, sched,
tracker and dma_rdq and attempt 2 of rx used the configuration of
section 1. The runs before them repaired without a setup margin, with the
platform's global routing capacity, and with a hold margin of 0.4 ns at
every endpoint of a unit with macros, which gives more hold delay than the
current margin at the flops and the same at the macro pins. The runs of
dma_post, regs, dma_cplout, host_np, host_resp and cont and attempt 2 of
dma_rd also used the constraints before the register inputs of section 1
were given their own delay, so their configuration inputs were timed with
the 4.0 ns of a logic port. Those constraints are stricter than the current
ones on those ports only.

The runs that ended without a final report are given in the following
table, with the worst setup slack in ns from the flow's own report at the
last stage that wrote one, after clock tree synthesis (CTS) or after global
routing (GRT). ``syn/pnr_check.py`` fails each of them for the missing
report.

===========  =======  ==================================================================  =====  ===========
Unit         Attempt  End of the run                                                      Stage  Setup slack
===========  =======  ==================================================================  =====  ===========
dma_rd       1        global routing failed on congestion (GRT-0232)                      CTS    -0.39
host_decode  1        stopped in detailed routing, RTL before the request registers       GRT    -2.15
cont         1        stopped in detailed routing, no time left                           GRT    +1.18
rx           1        stopped in detailed routing after the setup miss at global routing  GRT    -0.64
host_rd      1        stopped in detailed routing, RTL before the entry copies            GRT    -0.63
host_rd      2        stopped in detailed routing, no time left                           GRT    +0.32
sched        1        stopped in detailed routing, RTL before the early grant             GRT    -1.12
sched        2        stopped in detailed routing, no time left                           GRT    -0.13
host_wr      1        stopped in global routing for the register-input delays             CTS    +0.14
host_wr      2        stopped after 200 minutes in detailed routing                       GRT    +0.07
tracker      1        stopped in global routing for the register-input delays             CTS    -0.08
tracker      2        stopped in detailed routing, no time left                           GRT    -0.17
dma_rdq      1        stopped in global routing for the register-input delays             CTS    -0.75
dma_rdq      2        stopped after 200 minutes in detailed routing                       GRT    -0.92
rx           2        no final report in this revision, routing at 0 violations           GRT    +0.00
===========  =======  ==================================================================  =====  ===========

Attempt 2 of dma_rd placed the pins beside the cell band only and raised the
band from 200 um to 400 um, after attempt 1 failed global routing on
congestion near the right edge of the band. Attempt 3 repaired hold with a
0.4 ns margin and passed, after attempt 2 had met the 0.2 ns margin at
global routing and then lost 0.34 ns at two SRAM data pins in detailed
routing. Attempt 1 of host_rd, sched and host_decode ran before the RTL
changes named in the table, and attempt 1 of host_wr, tracker and dma_rdq
before the register inputs got their own delay. The runs of host_wr and
dma_rdq in attempt 2 were stopped after 200 minutes. ``make pnr`` itself
sets no time limit.

Attempt 1 of rx, with a 600 um band, gave 1,917 pins 2,504 slots on the two
band edges. Global routing then detoured the output nets around the
congested pin edges (``post_rd_data[249]`` ran about 1.6 mm for a pin 170 um
from its driver), and setup missed by 0.64 ns, so the run was stopped.
Attempt 2 raised the band to 900 um, which gives 3,754 slots. An earlier rx
run that was stopped in placement to free the machine is not counted.

In attempt 3 of sched and tracker, with the extra hold margin at the macro
pins only, the hold repair after clock tree synthesis inserted 7,216 and
3,721 buffers, against 13,393 and 5,773 in attempt 2. The worst setup slack
after global routing rose from -0.13 ns to +0.22 ns in sched and from
-0.17 ns to +0.30 ns in tracker, where the completion headers now have the
delay of a register input. In attempt 3 of dma_rdq, the NP request header is
a register input, and the worst setup slack after global routing rose from
-0.92 ns to +0.26 ns.

Detailed routing took most of each run. With the per-layer capacity of
section 1, the first iteration in host_rd ended with 9,568 violations
instead of 14,534 in attempt 2 (1,701 Metal2 shorts instead of 4,316) and
took 22 minutes instead of 37. In sched, rx and tracker, the last
two violations were Metal3 spacing between the clock input pin and a
neighbouring pin at the die edge, which the router resolved after several
more iterations.

5. Known Issues
===============

The following misses remain. Each is given with its best figure.

* rx has no final report in this revision. Attempt 2 met setup after
  global routing (+0.00 ns at the slow corner) and had reached 0 routing
  violations, and was in antenna repair when this revision was made.
* dma_rd passes in attempt 3 with setup +0.098 ns at the slow corner on
  ``stage_rd_data``, which leaves an SRAM macro (6.7 ns read access at the
  slow corner) with no flop before the port. The margin is narrow, and a
  register on the staging read data would widen it. That register has not
  been built.
* rx drives ``post_rd_data`` from its SRAM macros through one multiplexer
  to the port, and that path sets its setup margin. After clock tree
  synthesis in attempt 2 it missed by 0.07 ns and after global routing it
  met with 0.00 ns. A register before the port would add a cycle to the
  posted-buffer read of the DMA write path and has not been built.
* The passing runs of the eleven units made before the current
  configuration were not repeated with it. Their constraints are those of
  section 1 except where the table notes say otherwise, and only the repair
  settings differ.
* Every port of a unit is timed against the ideal clock edge while its flops
  sit behind 0.9 to 1.6 ns of clock tree. An output therefore loses the
  clock tree latency from its 8.25 ns, and an input with its 0.5 ns minimum
  delay needs about 1 ns of hold delay in front of every flop it reaches.
  Inside the block the flops at both ends of such a path sit behind the
  same tree. Port budgets taken from the timing of the whole block would
  remove both effects, and they have not been built.
