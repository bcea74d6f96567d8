# Grudziadz-FLL

Grudziadz-FLL is a flit-mode fabric link layer for a router linecard. It sprays
128-byte flits over up to eight SerDes lanes, protects each lane with its own
RS(544,514) FEC over GF(2^10), puts flits back in order at the receiver by a
12-bit sequence number, and recovers lost flits by go-back replay from the
oldest unacknowledged flit. It is written in Verilog-2005 for one 360 MHz core
clock on ASAP7.

```
 TX client --> gfl_spray --------------> lane queues, slot stages --> gfl_fec_enc x8 --> PMA TX x8
 (AXI4-S)        |  ^ replays                     ^ ack, epoch, marks
                 v  |                             |
               gfl_replay <-- peer ack, NAKs --+  |
                                               |  |
 PMA RX x8 --> gfl_align x8 --> gfl_rs_dec x8 --> gfl_rx_extract --> gfl_reseq --> RX client
                                                   |  lost set, NAKs     | delivered ack  (AXI4-S)
                                                   +---------------------+--> gfl_spray
 APB --> gfl_regs            gfl_link_ctrl (link state, INIT handshake, epochs)
```

## Features

- Two 960-bit payload slots per client beat on AXI4-Stream TX and RX, slot-valid in tuser.
- Up to eight lanes, PAM4 or NRZ, with weighted deficit round robin by lane rate.
- Per-lane framer with a 16-symbol systematic RS(544,514) encoder and marker insertion.
- Per-lane aligner with bit slip over all 160 offsets and lock and loss hysteresis.
- Per-lane RS decoder: 16-wide syndromes, riBM solver at one iteration per cycle,
  16-wide Chien search and Forney, a fast path for clean codewords.
- CRC-32 on every flit, lane marks and a loss rule that finds a lost flit without
  timers, NAK flits with a 512-bit bitmap, a 1024-flit replay window.
- Three-way INIT handshake with 2-bit epochs, link and per-lane soft resets.
- APB registers, per-lane and link counters, interrupts; C header in `sw/gfl_regs.h`.

## Documents

| document | contents |
| --- | --- |
| doc/interface.rst | ports, formats, registers, link protocol, resets: the specification |
| doc/architecture.rst | units, interfaces between them, pipelines, RAMs, budgets |
| doc/protocol_model.rst | the Murphi models of the link protocol and replay pipeline |
| doc/design_review.rst | review findings, fixes and the tests that cover them |
| doc/test_plan.rst | testbench, tests, cover points and how targets are measured |

## Running the checks

The test command, which `.ci/run` calls after installing what it needs:

```
make lint elab mutants test
```

| target | what it runs |
| --- | --- |
| lint | Verilator -Wall and slang on each shipped build (`rtl/*.f`) |
| elab | Yosys read_slang of gfl_top: no latch, loop, undriven or multiply driven net |
| mutants | the mutant table's rows for the units named in MUTANT_UNITS, each applied to a copy |
| test | unit testbenches (decoder, encoder, aligner, reference codec) and the top-level tests |
| model | rumur on `model/*.m` (outside CI) |
| synth | Yosys and OpenSTA on ASAP7 at 360 MHz, unit by unit (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, Python 3 with galois,
zlib, rumur (for `make model`) and the OpenROAD flow (for `make synth`).

## Measured results

Filled from the make targets named in each row.

## Known issues
