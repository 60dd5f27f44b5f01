# Sanderling-RC

Sanderling-RC is the transaction layer of a two-port PCIe Gen2 x2 root
complex for IHP SG13G2 at 80 MHz. The host reaches the devices through a
64-bit AXI4 slave, and the devices reach memory through a 256-bit AXI4
master. Each PCIe port exchanges TLPs with a data link layer model over a
128-bit stream with a header sideband. Device writes are fenced against
their memory responses, so an MSI, an INTx change, a device read or a
completion to the host never overtakes an earlier write of its port. A
faulty device is contained per port without stalling the host.

The specification is `doc/interface.rst`. The design review is
`doc/design_review.rst`, the protocol models are described in
`doc/models.rst`, and the formal proofs in `doc/formal.rst`.

## Block diagram

```
             host AXI4 slave (64b)                       APB4
                     |                                     |
              +---------------+                   +----------------+
              | snd_host_     |<----------------->| snd_regs       |
              | bridge        |  modes, status    +----------------+
              +---------------+                            |
               | P/NP    ^ release, ring read      +----------------+
               v         |                          | snd_contain-   |
        +-------------+ +-----------------+ errors  | ment           |
        | snd_ds_     | | snd_cpl_tracker |-------->+----------------+
        | sched (x2)  | | (x2)            |           gate, flush |
        +-------------+ +-----------------+                       v
          | TX   ^ Cpl          ^ completions       +------------------+
          v      |              |                   | snd_us_dma       |--> memory AXI4 (256b)
       link model|        +--------------+  posted, | staging 16 KB    |--> MSI stream, INTx
          |      +--------| snd_rx_check |--------->|                  |
          +-- RX -------->| (x2)         |  reads   +------------------+
                          +--------------+
```

## Features

| Feature | State |
|---|---|
| Host MemWr through two windows per port, split at MPS and at illegal byte enables, early B | tested at top level |
| Host MRd split at MRRS, completions reassembled in a 4 KB ring per port, R cut through per completion | tested at top level |
| ECAM CfgRd and CfgWr, Type 0 and Type 1, CRS visibility and retry | tested at top level |
| Downstream ordering table with sticky stamps, RO for completions, credit gating with the modulo rule | tested at top level and in the scheduler unit testbench |
| 32 tag values, 16 in flight, per-tag timers on a 1 us tick, quarantine of timed-out values | tested at top level and in the tracker unit testbench |
| Receive checks (format, length, 4 KB, MPS, byte enables, poison, overflow), posted buffer and credit return | tested at top level |
| Device MemWr to memory, one AWID per port, W back to back, 32 writes outstanding | tested at top level |
| MSI and INTx after every earlier BRESP of the port, IDO table, relaxed ordering | tested at top level |
| Device reads from 16 KB staging, completions at the RCB, UR and CA answers | tested at top level |
| Per-port containment with three trigger modes, first-error log, memory drain and link hold-down | tested at top level |
| APB4 register file and C header `sw/snd_rc_regs.h`, kept equal by a test | tested in the register unit testbench |
| The same enumeration, MMIO and DMA scripts compared with cocotbext-pcie's own root complex | tested at top level |

## Make targets

| Target | What it runs |
|---|---|
| `make setup` | installs the pinned Python packages |
| `make lint` | Verilator `-Wall` and slang on the shipped build and on the build with the bound checkers |
| `make elab` | Yosys (`read_slang`) elaboration, fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | the unit testbenches (`dv/unit`) and the top-level suite (`dv/test_top.py`) on Verilator with assertions on |
| `make synth` | OpenROAD flow synthesis on IHP SG13G2 with SRAM macros, then OpenSTA at the slow and fast corners |
| `make model` | the two Murphi models with rumur, outside CI |
| `make formal` | SymbiYosys proofs, outside CI |
| `make mutants` | the mutation table run, outside CI |
| `make format` | Verible formatting of the RTL |

The CI entry point is `.ci/run`, which installs the packages and runs
`make lint`, `make elab` and `make test`.

## Measured results

The following figures were measured on this revision. Each names the target
that measured it. Timing after synthesis is taken before placement, without
wire parasitics, and with the reset input left untimed because it is not yet
buffered.

| Figure | Specification | Measured | Target |
|---|---|---|---|
| AR handshake to first TX header beat, idle port, max over all seeds | at most 6 cycles | 5 cycles | `make test` |
| Last completion beat to RLAST, reads of at most two beats, max over all seeds | at most 4 cycles | 4 cycles | `make test` |
| Last completion beat to RLAST, 4 / 8 / 16 / 32 beats (reported only) | none | 6 / 10 / 18 / 22 cycles | `make test` |
| RX beats accepted during streaming DMA, per port | at least 94 % | 100 % on both ports | `make test` |
| Every host request of two contained ports answered at the 60-beat cap | at most 128 cycles | 121 cycles | `make test` |
| Flush of 60 owed beats while local answers share R | at most 128 cycles | 125 cycles | `make test` |
| Worst setup slack after synthesis, slow corner (1.08 V, 125 C) | 0 ns or more at 12.5 ns | +2.252 ns | `make synth` |
| Worst setup slack after synthesis, fast corner (1.32 V, -40 C) | 0 ns or more at 12.5 ns | +4.031 ns | `make synth` |
| Cells and area after synthesis, 40 SRAM macros included | none | 272,168 cells, 9.01 mm2 | `make synth` |

## Known issues

The following items are open. Each is a missed target, a feature not yet
built, a test finding not yet fixed, or a limit found by a model.

| Item | Kind | Reason and best figure |
|---|---|---|
| Hold before placement | open until layout | flop to SRAM macro pins miss hold by up to 0.8 ns (slow) and 0.35 ns (fast) before clock tree synthesis; hold repair after the clock tree is expected to fix them, but `make pnr` has not been run |
| `make pnr` and the gate-level netlist test | not built | the synthesized design has about 272,000 cells, so the layout must run unit by unit; no layout and no netlist simulation from X exist yet |
| Coverage target (90 % of lines and branches) | not built | a coverage build of the top-level suite wrote no coverage file, because the cocotb Verilator embedding exits through `exit()` before the simulator's coverage write; no figure exists |
| Formal proof `sched_credit` | time-out | the credit proof of the scheduler (depth 12) reached the 330 s limit in the latest `make formal` run, made with a synthesis on the same host; it passed in 272 s on the same RTL in an earlier run, so its depth must come down or its limit go up with a reason |
| Bounded proofs | limit | the scheduler ordering (depth 10), tracker tags (depth 7) and receive window (depth 14) proofs are bounded, so full queues are left to simulation (`make formal`, results in `doc/formal.rst`) |
| Mutation survivors m01, m14, m20, m25 | test findings | 26 of 30 deliberate test bugs are killed (`make mutants`); the four survivors need a new test or an equivalence proof, and `make mutants` is not yet part of CI because of them. By reading, m14 changes a default that appears unused once a request ends and m25 changes the reset value of `msi_data`, which is not observed while `msi_valid` is low (no proof run), while m20 marks the other port's posted data as read out and needs a test |
| Release with `dl_up` already high again | open case | when a link model raises `dl_up` while `link_disable` is still high, the released port sees no rise of `dl_up`, stays contained until `dl_up` falls, and then needs a second release; a link in the Disabled state does not do this, and the specification does not cover it yet |
| Late completion after the quarantine | limit (model MC-2) | a completion arriving more than one timeout period after its request expired, with a byte count and lower address that match a newer request on the reused tag value, is taken as that request's data (specification section 8.3) |
| Yices | tool fault | Yices 2.7.0 answered one bit-vector query wrongly during the proofs, so every proof uses Bitwuzla |

## Packages

The testbench uses cocotb 2.1.0, cocotbext-axi 0.1.28, cocotbext-pcie 0.2.16,
cocotbext-apb 1.1.0 and pytest 9.2.0 from PyPI, Verilator 5.052, slang and
Yosys with `read_slang`, and the OpenROAD flow with the IHP SG13G2 PDK for
synthesis.
