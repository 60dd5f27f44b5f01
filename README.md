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
that measured it.

| Figure | Specification | Measured | Target |
|---|---|---|---|
| AR handshake to first TX header beat, idle port, max over all seeds | at most 6 cycles | 5 cycles | `make test` |
| Last completion beat to RLAST, reads of at most two beats, max over all seeds | at most 4 cycles | 4 cycles | `make test` |
| Last completion beat to RLAST, 4 / 8 / 16 / 32 beats (reported only) | none | 6 / 10 / 18 / 22 cycles | `make test` |
| RX beats accepted during streaming DMA, per port | at least 94 % | 100 % on both ports | `make test` |
| Every host request of two contained ports answered at the 60-beat cap | at most 128 cycles | 121 cycles | `make test` |
| Flush of 60 owed beats while local answers share R | at most 128 cycles | 125 cycles | `make test` |
| Clock, slow corner, worst setup slack after synthesis | 80 MHz | SYNTH_SLOW | `make synth` |
| Clock, fast corner, worst setup slack after synthesis | 80 MHz | SYNTH_FAST | `make synth` |
| Cells and area after synthesis | none | SYNTH_AREA | `make synth` |

## Known issues

KNOWN_ISSUES

## Packages

The testbench uses cocotb 2.1.0, cocotbext-axi 0.1.28, cocotbext-pcie 0.2.16,
cocotbext-apb 1.1.0 and pytest 9.2.0 from PyPI, Verilator 5.052, slang and
Yosys with `read_slang`, and the OpenROAD flow with the IHP SG13G2 PDK for
synthesis.
