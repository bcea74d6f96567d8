# Grudziadz-FLL

Grudziadz-FLL is a flit-mode fabric link layer for a router linecard. It sprays
128-byte flits over up to eight SerDes lanes, protects each lane with its own
RS(544,514) FEC over GF(2^10), puts flits back in order at the receiver by a
12-bit sequence number, and recovers lost flits by selective replay on any
healthy lane. Lanes can be added and removed while traffic runs. It is written
in Verilog-2005 for one 360 MHz core clock on ASAP7.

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
- Selective replay: a queue of four NAK records, a pipelined find-first scan of
  each 512-bit map, per-number holdoff at the TX and NAK timers at the RX, and
  an ack timeout that replays the oldest flit alone. Every replay and every NAK
  is sent twice, on two lanes.
- Replays and NAKs go to data lanes that the far RX reports locked and healthy.
  Lanes are added and removed under traffic by register writes (LANE_TX_EN,
  LANE_DATA_EN), with per-lane TX data counters to follow each step.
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
make lint elab mutants test formal coverage
```

| target | what it runs |
| --- | --- |
| lint | Verilator -Wall and slang on each shipped build (`rtl/*.f`) |
| elab | Yosys read_slang of gfl_top: no latch, loop, undriven or multiply driven net |
| mutants-eqy | eqy proofs that waived mutants are equivalent to the shipped RTL (dv/mutants/eqy/, outside CI) |
| mutants | the mutant table's rows: the FEC units' rows each in its own copy and unit testbench, the other units' rows together in one top-level testbench build (the mutant schema) |
| test | unit testbenches (decoder, encoder, aligner, reference codec) and the top-level tests |
| formal | SymbiYosys proofs of the resequencer, link control, lane queue, new-flit buffer, replay buffer and decoder control on small harnesses (formal/) |
| coverage | merged line, branch and cover-point coverage of the test runs, against the targets and dv/coverage/exclusions.txt |
| model | rumur on `model/*.m` (outside CI) |
| synth | Yosys and OpenSTA on ASAP7 at 360 MHz, unit by unit (outside CI) |
| synth-full | gfl_top at eight lanes linked from its unit netlists and timed as one design (outside CI) |
| pnr | the OpenROAD flow to detailed routing for the units in PNR_UNITS (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices,
bitwuzla and ABC (for `make formal`), Python 3 with galois, zlib, rumur (for
`make model`), the OpenROAD flow (for `make synth` and `make pnr`) and Icarus
Verilog (for `make gls`).

## Measured results

Figures from one run of `.ci/run` on this 8-core machine (seed 1 of each
test, Verilator 5.052), except where the row says otherwise.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency TX client to RX client, 8 PAM4 lanes, zero skew, no errors, worst slot | 150 cycles | 73 cycles | make test (top_latency) |
| the same at NRZ | 150 cycles | 129 cycles | make test (top_latency) |
| the same with every codeword corrected by the decoder, PAM4 | reported only | 148 cycles | make test (top_latency) |
| burst of 40 flits at zero skew, PAM4, worst flit | reported only | 86 cycles | make test (top_latency) |
| goodput at 8 PAM4 lanes, 1 uncorrectable codeword in 200 per lane, 1 us complete loop (358 cycles), against error-free, 90,000 cycles with about 100 uncorrectable codewords per direction | 98% | 98.8% (A to B), 99.0% (B to A) | make test (top_goodput) |
| the same at 1 us and 2 us of lane round trip (loops of 624 and 989 cycles) | reported only | 82.2% and 61.7% (A to B), 82.9% and 60.9% (B to A) | make test (top_goodput) |
| error-free goodput against summed lane capacity at the shortest, 1 us and 2 us loops | within 2% | 99.2% to 99.3% | make test (top_goodput) |
| goodput against summed lane capacity, 1, 2, 4 and 8 lanes, PAM4, NRZ and mixed | within 2% | 98.99% to 100.5% | make test (top_goodput_mix) |
| goodput after a lane is added under traffic, against the new capacity | reported only | 99.7% before and after | make test (top_lane_add) |
| decoder, last beat in to first beat out, clean codeword | none | 3 cycles | make test (rs_dec_order) |
| decoder, the same for a codeword that needs correction | none | 74 cycles | make test (rs_dec_order) |
| tests | all pass | 73 passed, 0 failed, 2 known issues | make test |
| line and branch coverage of the RTL, block | 90% | lines 1073 of 1073 (100%), branches 545 of 552 (98.7%) | make coverage |
| cover points and bins of the test plan | all hit | 287 of 290, 3 known misses | make coverage |
| formal proofs | all pass | 7 of 7 pass, 6 unbounded (link_ctrl and spray_lane by pdr, reseq_window, reseq_data, spray_ingress and replay by k-induction) and rs_dec bounded at depth 28, 167 s in all | make formal |
| mutants of the FEC units | all killed or waived | 9 killed, 1 waived (M13) | make mutants |
| mutants of the units tested at the top level | all killed or waived | 12 killed, 3 waived (M03, M26, M32), 6 not killed (M04, M21, M24, M27, M29, M34), from one make mutants run outside .ci/run | make mutants |
| protocol models | no error | link: 3.26 M states to depth 20, replay pipeline: 895,004 states, full, in about 180 s | make model (run once, not in CI) |

The goodput spread over seeds 1 to 3 is in doc/test_plan.rst. Seed 1 is the
one CI runs.

## Synthesis

`make synth` runs the OpenROAD flow's synthesis step (Yosys with slang) and
OpenSTA on ASAP7 at 2778 ps (360 MHz), the slow corner, before placement, unit
by unit from one config and SDC (syn/config.mk, syn/constraint.sdc).
`make synth-full` builds gfl_top at eight lanes from unit netlists, with every
unit synthesized once per parameter set, and times the linked netlist as one
design with the same SDC (syn/README.rst, Full-size block). `make synth-top`
runs gfl_top flat with one lane.

| design | cells | flops | area um2 | worst slack ps | macros | target |
| --- | --- | --- | --- | --- | --- | --- |
| gfl_top, eight lanes | 1,616,394 | 149,062 | 314,473 | 1150.8 | 32 fakeram7_256x256, 24 fakeregfile_128x64 | `make synth-full-link` |
| gfl_rx_extract | 211,062 | 35,563 | 30,657 | 920.4 | none | `make synth-gfl_rx_extract` |
| gfl_spray | 244,997 | 35,384 | 33,683 | 1015.3 | none | `make synth-gfl_spray` |
| gfl_replay | 92,954 | 8,919 | 55,307 | 1007.1 | 16 fakeram7_256x256 | `make synth-gfl_replay` |
| gfl_rs_dec | 81,272 | 3,997 | 11,863 | 1603.2 | 3 fakeregfile_128x64 | `make synth-gfl_rs_dec` |
| gfl_reseq | 76,645 | 6,867 | 53,607 | 1189.3 | 16 fakeram7_256x256 | `make synth-gfl_reseq` |
| gfl_fec_enc | 31,130 | 2,897 | 4,390 | 1700.4 | none | `make synth-gfl_fec_enc` |
| gfl_regs | 11,882 | 2,087 | 1,787 | 1478.1 | none | `make synth-gfl_regs` |
| gfl_align | 9,869 | 620 | 1,161 | 1232.8 | none | `make synth-gfl_align` |
| gfl_link_ctrl | 825 | 128 | 122 | 1693.7 | none | `make synth-gfl_link_ctrl` |
| gfl_top, one lane | 534,439 | 54,888 | 159,051 | 1088.2 | 32 fakeram7_256x256, 3 fakeregfile_128x64 | first release's `make synth` |

Every row but the last is from the current RTL. The eight-lane gfl_top meets
the clock with 1150.8 ps to spare and no negative slack anywhere. Its worst
path runs from the resequencer's expected number (u_reseq, rs_expected) through
31 cells to a flop of the extractor's NAK request map (u_rx_extract, u_nak),
so it is also the worst register to register path. About half
of its 1.6 ns is the buffer tree that carries rs_expected across both units.
The linked netlist took about 5 minutes and 3.9 GB to load and 5 to 10
minutes and up to 5.9 GB to time, under an 8 GB cap. The unit runs took
between 4 and 56 minutes each on a shared machine.

The eight-lane row was built from the parts of `make synth-full` run one by
one (`make synth-<unit>`, `make synth-gfl_fec_enc-lane1` to `lane7`, `make
synth-gfl_top-shell`) and then `make synth-full-link`. The whole of `make
synth-full` was not run as one command. The last `make synth-full-link` was
stopped in timing by the machine's out-of-memory killer, at 5.1 GB while other
jobs were running, so its timing step was repeated alone with the same
command and gave the same figures as the run before it.

make synth-full leaves out the register to register and port to port searches
of syn/sta.tcl, because a search from a list of start pins did not finish on
gfl_spray or gfl_rx_extract (35,000 flops each) in about 20 minutes. The rows of
those two units come from a timing rerun of their netlists without those
searches. The other unit rows are complete `make synth-<unit>` runs.

The one-lane gfl_top row is still the first release's, with the old extractor
and replay buffer. `make synth-top` was started on the current RTL beside the
eight-lane run, and we stopped it after about 95 minutes, still in technology
mapping, to free memory for the eight-lane timing.

Every unit meets the clock. `make gls` runs the gfl_regs netlist in Icarus from
unknown values with the ASAP7 cell models and checks that every control output
is known after reset.

## Layout

`make pnr` takes the units in PNR_UNITS through the OpenROAD flow on ASAP7 to
detailed routing, from the same config and SDC as synthesis, and times the
routed design with extracted parasitics at the slow (WC) and fast (BC)
corners. Slacks are in ps against the 2778 ps clock, and cells exclude fill
and tap cells. syn/README.rst describes the flow and its reports.

| unit | cells | area um2 | unrouted nets | DRC | WC setup | WC hold | BC setup | BC hold | target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gfl_link_ctrl | 1,152 | 149.4 | 0 | 0 | 1418.5 | 14.2 | 1554.9 | 4.9 | `make pnr-gfl_link_ctrl` |

Only gfl_link_ctrl was laid out in full. Its run was made with a hold repair
margin of 0, before HOLD_SLACK_MARGIN was set to 20 ps in syn/config.mk, and
has not been repeated with the margin. gfl_align was started with `make
pnr-gfl_align` and stopped in its second detailed routing pass, after about an
hour, so it has no routed figures. Its global routing had no overflow, and the
flow's report after global routing (estimated parasitics, worst of both
corners) gives 953.5 ps of setup slack and 37.1 ps of hold slack, with about
1,500 hold buffers. The first detailed routing pass left 4,566 DRC violations
and the second had brought them to 2,829 at 70% when the run was stopped. These
are interim figures and not the routed check of the table. gfl_regs (10,314
cells) was not started for lack of time. The other units were not run because
they are above 15,000 cells (gfl_fec_enc at 31,130, the rest above 77,000).
Units above 40,000 cells must be laid out one at a time with more memory than
was free here, or at a reduced NUM_LANES.

The routed gfl_link_ctrl netlist passes its reset check (`make
gls-gfl_link_ctrl`, every output known from reset on, seed 1). `make gls` also
checks the routed gfl_align netlist, so it fails until a gfl_align layout has
been made. OpenSTA warns (STA-1111) that the FF library of the platform has
timing groups on its XOR2, XNOR2 and HA cells that the SS library lacks. We
have not checked which delays those arcs get at BC.

## Known issues

- top_cover_init_reorder fails on a_formal_init_period in link control's SVA twin at cycle 107, right after the test lowers INIT_PERIOD from 64 to 8, because the assertion's bound does not allow for an INIT timer that is already past the new period. Its former failure, a lane queue overflow at INIT_PERIOD 8 with 48 beats of skew, is closed by slot alternation, and with the error limit raised the test reports nothing else and passes.
- top_nak_queue_full fails on the reference model, not on a counter or on delivery. To fill the NAK queue it runs NAK_PERIOD 4 and HOLDOFF_PERIOD 1, outside the specification's holdoff rule, so the far RX NAKs a missing number every few cycles and the TX, with its holdoff expired, replays it again each time. The model merges repeated NAKs for a number into one replay, as holdoff does at specified periods, and reports the later replays as unexplained. Every flit is delivered exactly once and CNT_NAK_DROP counts.
- Three cover points of the test plan are not hit (dv/coverage/known_misses.txt): an ack and a NAK for the same number in one cycle, a flit dropped for a CRC error (which needs a miscorrected codeword), and the ack timeout's read of O meeting a scanned candidate.
- The RX lane queues are two flits deep because the sprayer never sends two flits of one kind (DATA of one bank, NAK or INIT) in consecutive slots of a lane (doc/architecture.rst, Slot alternation). That depth comes from a cycle model with random lane skews and kinds and a local search, not from a proof, and DATA of one bank on seven or eight lanes has no directed top-level test.
- STATUS flits carry no order, so a STATUS overtaken by an older copy on a slower lane can leave FAR_LANES stale until the next STATUS (Design review row 30, no test). This belongs with lane health in the third release.
- After rst_n of one end with an unchanged epoch, the UP peer takes that end's NULL and STATUS marks (4095) as current until the next INIT re-initializes it, which can count numbers in CNT_LOST and send NAKs for them for up to about one INIT_PERIOD. Found by reasoning, no test.
- The five counterexamples of the replay pipeline model (Design review rows 31 to 35) are fixed by design and checked by the model and the bound checkers, but rows 31 to 34 have no directed top-level test.
- The link model is searched to a depth of 20 rules, not exhaustively, and checks no liveness. The replay pipeline model leaves out the output queue, stale acks and the ack timer's count (doc/protocol_model.rst).
- The protocol model's precaution of sending INIT instead of NULL in empty slots while in INIT is not built; the bounded model found no failure without it.
- Mutants M13 (aligner), M03, M32 (sprayer) and M26 (registers) survive their tests. M26 and M32 are proved equivalent by eqy (make mutants-eqy, about 11 minutes for both). M13 and M03 are waived as equivalent by reasoning only.
- Six mutants of the units tested at the top level survive their tests (M04, M21, M24, M27, M29, M34). None is equivalent. Three of them change what a flush leaves, and their tests do not re-initialize the link after bring-up. doc/test_plan.rst (Mutants) gives what each test misses. Mutants M06, M07, M20, M23 and M28 left the table because their lines were rewritten.
- The decoder's formal proof is bounded (depth 28 at 5-beat codewords).
- The replay buffer's proof leaves the NAK record scan open, so it covers no holdoff, ack timeout or record rule, and it checks a replay's data against the flit written for its number only while that number has been written once since the flush (Test plan, Formal proofs).
- gfl_top at eight lanes is synthesized from unit netlists (`make synth-full`), so nothing is optimized across unit boundaries, and it is timed before placement only. Layout has run only on gfl_link_ctrl (see Layout). The gfl_align layout did not finish, the gfl_regs layout was not run, and the gfl_link_ctrl layout was made before the 20 ps hold repair margin was set.
- `make gls` fails because no gfl_align layout has completed, and its gate-level reset check needs the routed netlist.
