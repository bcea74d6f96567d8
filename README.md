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
- Lane health per RX lane over windows of codewords, from the decoder's
  corrected symbols and uncorrectable codewords against programmable limits,
  with a programmable run of clean windows before a lane is healthy again.
- Replays and NAKs go to data lanes that the far RX reports locked and healthy
  in numbered STATUS flits, which never turn FAR_LANES back to an older report.
  Lanes are added and removed under traffic by register writes (LANE_TX_EN,
  LANE_DATA_EN), with per-lane TX data counters to follow each step.
- Three-way INIT handshake with 2-bit epochs, link and per-lane soft resets. A
  DOWN side sends only INIT, so quick repeated resets leave the peer nothing to
  take as current.
- APB registers (register map 3.0), per-lane and link counters, eight
  interrupt causes with per-lane lock and health causes; C header in
  `sw/gfl_regs.h`.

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
| mutants | the mutant table's rows: the FEC units' rows each in its own copy and unit testbench, the other units' rows together in one top-level testbench build (the mutant schema), each schema run ending at its first error |
| test | unit testbenches (decoder, encoder, aligner, reference codec) and the top-level tests, the longest first |
| formal | SymbiYosys proofs of the resequencer, link control, lane queue, new-flit buffer, replay buffer, NAK record queue and scan, and decoder control on small harnesses (formal/) |
| coverage | merged line, branch and cover-point coverage of the test runs, against the targets and dv/coverage/exclusions.txt |
| model | rumur on `model/*.m` (outside CI) |
| range | the range grid of dv/tb/range_points.txt on one top-level build, JOBS runs at a time, one line per configuration and loop (outside CI) |
| synth | Yosys and OpenSTA on ASAP7 at 360 MHz, unit by unit (outside CI) |
| synth-full | gfl_top at eight lanes linked from its unit netlists and timed as one design (outside CI) |
| pnr | the OpenROAD flow to detailed routing for the units in PNR_UNITS (outside CI) |
| gls | gate-level reset checks of the routed units that have a testbench, in Icarus (outside CI) |
| gls-top | top_traffic_pam4x8 in Verilator with the units in GLS_TOP_UNITS (every unit by default) as synthesized netlists, each verilated once into a library (outside CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with yices,
bitwuzla and ABC (for `make formal`), Python 3 with galois, zlib, rumur (for
`make model`), the OpenROAD flow (for `make synth` and `make pnr`) and Icarus
Verilog (for `make gls`).

## Measured results

Figures from one run of `.ci/run` on this 8-core machine (seed 1 of each
test, Verilator 5.052), except where the row says otherwise.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| latency TX client to RX client, 8 PAM4 lanes, zero skew, no errors, worst slot | 150 cycles | 76 cycles | make test (top_latency) |
| the same at NRZ | 150 cycles | 128 cycles | make test (top_latency) |
| the same with every codeword corrected by the decoder, PAM4 | reported only | 147 cycles | make test (top_latency) |
| burst of 40 flits at zero skew, PAM4, worst flit | reported only | 86 cycles | make test (top_latency) |
| goodput at 8 PAM4 lanes, independent symbol errors at 1.40% per symbol (1 uncorrectable codeword in 201 per lane), 1 us complete loop probed under those errors (358 cycles, lane delay 41), against error-free, 90,000 cycles with 115 and 100 uncorrectable codewords | 98% | 98.10% (A to B), 98.69% (B to A), and 98.64% to 99.06% on seeds 2 to 4 (doc/test_plan.rst) | make test (top_goodput) |
| the same at 1 us of lane round trip (loop of 636 cycles) | reported only | 82.4% (A to B), 80.5% (B to A) | make test (top_goodput_rt1) |
| the same at 2 us of lane round trip (loop of 992 cycles) | reported only | 60.4% (A to B), 61.0% (B to A) | make test (top_goodput_rt2) |
| error-free goodput against summed lane capacity at the shortest, 1 us and 2 us loops | within 2% | 99.2% to 99.3% | make test (top_goodput) |
| goodput against summed lane capacity, 1, 2, 4 and 8 lanes, PAM4, NRZ and mixed | within 2% | 98.99% to 100.5% | make test (top_goodput_mix) |
| error-free goodput against summed lane capacity over the range grid, all 24 configurations at the shortest, 1 us and 2 us loops, both directions, STATUS_PERIOD at its reset value of 4096, worst point: five NRZ lanes (0, 1, 2, 3, 6), 48 beats of skew, 2 us loop (725.8 cycles) | within 2% | 99.27%, all 72 points from 99.27% to 100.28% and on their loops | make range (seed 1) |
| the same, one NRZ lane (lane 5), shortest loop (191.4 cycles) | within 2% | 99.67% (A to B and B to A) | make test (top_range_worst_nrz1) |
| the same, lanes 2, 5 and 7 at NRZ, 48 beats of skew, 1 us loop (355.9 cycles) | within 2% | 99.80% (A to B and B to A) | make test (top_range_worst_nrz257) |
| the same, eight PAM4 lanes, 48 beats of skew, 2 us loop (718.8 cycles) | within 2% | 99.76% (A to B), 99.87% (B to A) | make test (top_range_worst_pam4x8) |
| the same in the named tests' shorter window, shortest loop, 48 beats of skew: six NRZ lanes (0, 2, 3, 5, 6, 7), five (0, 1, 2, 3, 6) and all eight | within 2% | 99.71%, 99.14% and 99.50%, the lower direction of each | make test (top_range_worst_nrz6, top_range_worst_nrz5, top_range_worst_nrz8) |
| the same, six NRZ lanes (0, 2, 3, 5, 6, 7), 2 us loop (728.1 cycles) | within 2% | 99.12% (A to B), 99.32% (B to A) | make test (top_range_worst_nrz6_2us) |
| goodput after a lane is added under traffic, against the new capacity | reported only | 99.7% before and after | make test (top_lane_add) |
| goodput after B's driver removes A's degraded lane 6 on the health interrupt, against the seven remaining PAM4 lanes, over 6,000 cycles from 3,000 cycles after A's FAR_LANES shows the lane unlocked, no errors in that window (seed 1, outside a .ci/run) | within 2% | 99.89% (A to B), against 99.78% on eight lanes before the lane degraded | make test (top_health_remove_on_irq) |
| decoder, last beat in to first beat out, clean codeword | none | 3 cycles | make test (rs_dec_order) |
| decoder, the same for a codeword that needs correction | none | 74 cycles | make test (rs_dec_order) |
| tests | all pass | 143 passed, 0 failed, no known failure | make test (in .ci/run) |
| .ci/run on a clean clone, 8 cores, empty HOME | half an hour and under 150 CPU-minutes | 26 minutes 6 s wall, 126.3 CPU-minutes user and 2.3 system, with no other work on the machine: 143 tests passed, no known failure, mutants 40 killed, 3 waived and 3 known survivors, formal 8 of 8, coverage passed (lines 1183 of 1183, branches 582 of 588, cover points 339 of 339). The 13 restart tests added with the release by last good counts take 15.8 CPU-minutes of it, and the five of them that cut codeword 4095 (top_restart_kept_tx_en_one_lane, _rst_one_lane, _tx_en_all_lanes, _rst_all_lanes and _late_cut) 11.9, because each first runs a lane to that codeword | .ci/run |
| the same on two cores (taskset -c 0,1, so JOBS=2), clean clone, empty HOME | well under 120 minutes | 51 minutes 52 s wall, 97.2 CPU-minutes user and 2.0 system, with no other work on the machine: 143 tests passed, no known failure, mutants 40 killed, 3 waived and 3 known survivors, formal 8 of 8, coverage passed with the same figures as on eight cores | .ci/run under taskset -c 0,1 |
| CPU time of top_traffic_pam4x8 (10,507 cycles), coverage build, seed 1, in one make test run with 2 jobs on a machine at a load of about 10 | reported only | 4.1 s, against 26.4 s before the simulation changes | make test JOBS=2 (top_traffic_pam4x8) |
| CPU time of top_goodput (about 221,000 cycles), coverage build, the same run | reported only | 84 s, against 1,686 s of wall time in the CI run before the simulation changes, with the same goodput figures | make test JOBS=2 (top_goodput) |
| CPU time of top_goodput_rt1, top_goodput_rt2, top_goodput_mix and top_latency, coverage build, the same run | reported only | 58 s, 65 s, 30 s and 32 s | make test JOBS=2 (top_goodput_rt1, top_goodput_rt2, top_goodput_mix, top_latency) |
| CPU time of top_rogue_stale, top_status_forget, top_status_forget_in_init and top_link_down_timeout, coverage build, the same run | reported only | 4 s, 10 s, 7 s and 3 s | make test JOBS=2 (top_rogue_stale, top_status_forget, top_status_forget_in_init, top_link_down_timeout) |
| CPU time of top_lock_loss_bad, top_lock_loss_uncorr, top_irq_w1c_last_bit, top_status_upper_half and top_status_epoch_edge, coverage build, the same run | reported only | 5 s, 4 s, 4 s, 4 s and 13 s (39,725 cycles). At a load of about 30 the same tests took 9 to 32 s and 107 s, so the load moves these figures by a factor of up to eight (Known issues) | make test JOBS=2 (top_lock_loss_bad, top_lock_loss_uncorr, top_irq_w1c_last_bit, top_status_upper_half, top_status_epoch_edge) |
| top-level testbench build with coverage, two compiler jobs, on a machine at a load of about 6 | reported only | 4 min 32 s wall and 7.9 CPU-minutes, 1.8 GB peak (the Verilator front end) | make build/tb/Vtb_top TOP_BUILD_JOBS=2 |
| line and branch coverage of the RTL, block | 90% | lines 1163 of 1163 (100%), branches 576 of 582 (99.0%) | make coverage |
| cover points and bins of the test plan | all hit | 339 of 339 | make coverage |
| formal proofs | all pass | 8 of 8 pass, 7 unbounded (link_ctrl and spray_lane by pdr, reseq_window and reseq_data by k-induction at k=10, spray_ingress, replay and replay_nak at k=4) and rs_dec bounded at depth 28, which spans one 5-beat codeword in, its latency bound of 19 cycles and its 5 beats out with the queue full behind it (doc/test_plan.rst, What is not proven), 168 s of proof time in the .ci/run above | make formal |
| mutants of the FEC units | all killed or waived | 9 killed, 1 waived (M13, by reasoning) | make mutants JOBS=2 |
| mutants of the units tested at the top level, one schema build | all killed or waived | 29 killed in the .ci/run above, each by its table test alone (M21 by top_nak_period_start, M38 on seed 1 only by top_status_order, since replaced by top_status_upper_half, doc/test_plan.rst, Choice of tests), 2 waived (M26 proved equivalent by eqy, M32 proved before the last change of gfl_spray_ctrl), 3 known survivors of the release window (M44, M46, M47, Known issues) | make mutants |
| make mutants from an empty build folder, 2 jobs, on a machine at a load of about 12 | reported only | 8 min 57 s wall and 11.5 CPU-minutes, 35 killed and 3 waived. The schema build took 489 s of it, and the schema runs 47 s of wall time and 43 CPU-s | make mutants JOBS=2 |
| top_traffic_pam4x8 (seed 1, 10,507 cycles) with gfl_link_ctrl, gfl_regs, gfl_align, gfl_rs_syndrome and gfl_rs_roots as synthesized netlists in both gfl_top, outside a .ci/run | pass, log as on RTL | pass, log the same as the RTL run apart from timing lines, 28 s run | make gls-top |
| the same with gfl_rs_ribm, gfl_rs_forney and gfl_rx_extract added as netlists | pass, log as on RTL | not run, the libraries built but the testbench not, for lack of free memory (Known issues) | make gls-top |
| protocol models | no error | link: 1.69 M and 3.91 M states to depth 20 in two runs, replay pipeline: 895,004 states, full, in about 180 s | make model (run once, not in CI) |

The goodput spread over seeds 1 to 3 is in doc/test_plan.rst. Seed 1 is the
one CI runs.

## Synthesis

`make synth` runs the OpenROAD flow's synthesis step (Yosys with slang) and
OpenSTA on ASAP7 at 2778 ps (360 MHz), the slow corner, before placement, unit
by unit from one config and SDC (syn/config.mk, syn/constraint.sdc).
`make synth-full` builds gfl_top at eight lanes from unit netlists, with every
unit synthesized once per parameter set, and times the linked netlist as one
design with the same SDC (syn/README.rst, Full-size block). gfl_top has no
flat synthesis target, because a flat run did not finish on this machine.

The figures below come from one `make synth-full` run on the third release's
RTL as it stood before the last design review fixes (design review rows 53 to
56). Those fixes split gfl_regs_events out of gfl_regs, narrow the decoder's
corrected-symbol count to four bits, change which DATA flits take a lane mark
in gfl_rx_check and how gfl_rx_health loads the lane ID and forms its healthy
mask, and raise the reset STATUS_PERIOD. They move a few gates in gfl_regs,
gfl_rs_dec and gfl_rx_extract. Since then the ingress of the sprayer, the
replay buffer and the resequencer have been split into sub-blocks and the
counters of gfl_regs_events made instances of gfl_regs_counter, which change
the structure but not the behaviour at the units' ports. The run was not
repeated after these changes.

| design | cells | flops | area um2 | worst slack ps | macros | target |
| --- | --- | --- | --- | --- | --- | --- |
| gfl_top, eight lanes | 1,621,380 | 149,371 | 314,993 | 993.4 | 32 fakeram7_256x256, 24 fakeregfile_128x64 | `make synth-full` |
| gfl_rx_extract | 210,179 | 35,663 | 30,682 | 1015.6 | none | `make synth-full` |
| gfl_spray | 248,160 | 35,448 | 33,880 | 811.8 | none | `make synth-full` |
| gfl_replay | 92,954 | 8,919 | 55,307 | 1007.1 | 16 fakeram7_256x256 | `make synth-full` |
| gfl_rs_dec | 81,499 | 3,997 | 11,885 | 1578.7 | 3 fakeregfile_128x64 | `make synth-full` |
| gfl_reseq | 76,645 | 6,867 | 53,607 | 1189.3 | 16 fakeram7_256x256 | `make synth-full` |
| gfl_fec_enc, LANE_ID 0 | 31,130 | 2,897 | 4,390 | 1700.4 | none | `make synth-full` |
| gfl_regs | 12,459 | 2,171 | 1,865 | 1489.5 | none | `make synth-full` |
| gfl_align | 9,869 | 620 | 1,161 | 1232.8 | none | `make synth-full` |
| gfl_link_ctrl | 1,138 | 189 | 170 | 1641.0 | none | `make synth-full` |

Every row comes from one `make synth-full SYN_JOBS=1` on the present RTL
(register map 3.0, lane health, interrupts, STATUS numbers). gfl_spray and
gfl_rx_extract are timed without the register to register and port to port
searches, because those searches did not finish on them in 20 minutes
(SYN_STA_UNFILTERED in syn/synth.mk). The gfl_rs_dec row includes the
asynchronous reset of the syndrome register, which adds 227 cells to the whole
decoder. The gfl_fec_enc and gfl_align rows come from the run before, on the
RTL they had then. gfl_replay and gfl_reseq were later split into
sub-blocks without a change of logic and have not been synthesized whole
since. The release of restarted lanes by last good counts later changed
gfl_fec_enc, gfl_align, gfl_rx_health, gfl_rx_check, gfl_spray_ctrl and
gfl_spray_dispatch, and make synth-full has not been run on that RTL. The
layouts of gfl_align and gfl_rx_health are on it (Layout).

Every unit meets the clock. The sprayer is the tightest unit at 811.8 ps. Its
worst path crosses 29 cells from the offered replay flit (rb_rp_flit) to the
bank-aware replay ready of its dispatcher (u_dispatch, sp_rb_rp_ready). The
extractor's worst path now runs from the resequencer's expected number
(rs_expected) to the limit register of the loss rule (u_loss), with 1015.6 ps
to spare.

The eight-lane gfl_top meets the clock with 993.4 ps to spare and no negative
slack anywhere. Its worst path runs through 37 cells from the replay buffer's
output queue head (u_replay, out_head_q) to the bank-aware replay ready of the
sprayer's dispatcher (u_spray, u_dispatch, sp_rb_rp_ready), as before.

The run took 2 hours 38 minutes on a machine loaded by layout runs and
testbench builds (a load of 15 to 23 on its eight cores). The unit runs took
32 s (gfl_link_ctrl) to 34 minutes (gfl_rs_dec), the encoder lanes about 3
minutes each, and loading and timing the linked design 5.5 minutes. The
largest process was OpenSTA on the linked design at 5.9 GB, and no unit run
went above 1.6 GB. SYN_JOBS stayed at 1 for the whole run, because the free
memory was below 12 GB until its last half hour.

The flat one-lane target was dropped. Its last complete run was on the first
release's RTL, and a run on later RTL was stopped after about 95 minutes,
still in technology mapping.

## Layout

`make pnr` takes the units in PNR_UNITS through the OpenROAD flow on ASAP7 to
detailed routing, from the same config and SDC as synthesis, and times the
routed design with extracted parasitics at the slow (WC) and fast (BC)
corners. Slacks are in ps against the 2778 ps clock, and cells exclude fill
and tap cells. A unit passes when every net is routed, the router leaves no
DRC violation and no setup, hold, recovery or removal slack is negative at
either corner. syn/README.rst describes the flow, its reports and every run.

A unit's rst_n is timed like its other inputs, with a minimum and a maximum
input delay, because inside gfl_top it is the flop output of gfl_reset_sync.
Recovery and removal are therefore checked on every reset pin. Only the
asynchronous rst_n of gfl_top keeps a false path.

The minimum input delay of 20 ps counts from the clock of the unit's earliest
flop, and each hold and removal check counts the clock of its own flop, so a
flop later in the unit's clock tree gets its extra hold margin in the unit's
layout. The layouts assume a skew budget of 20 ps between units. gfl_top must
clock the earliest flop of every unit and its own reset synchronizer within
20 ps of each other at both corners (syn/README.rst, Settings). The earliest
flop and the clock latency range of each corner are at the end of a unit's
timing report.

| unit | cells | unrouted | DRC | WC setup | WC hold | WC recovery | WC removal | BC setup | BC hold | BC recovery | BC removal | peak memory | wall time | target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| gfl_link_ctrl | 1,480 | 0 | 0 | 1517.1 | 34.1 | 1880.1 | 23.7 | 1895.8 | 24.6 | 2072.1 | 20.0 | 1.3 GB | 4 min | `make pnr-gfl_link_ctrl` |
| gfl_align | 9,891 | 0 | 0 | 933.2 | 41.9 | 1859.5 | 44.6 | 1674.8 | 25.0 | 2052.4 | 30.4 | 4.1 GB | 101 min | `make pnr-gfl_align` |
| gfl_regs | 14,927 | 0 | 0 | 1074.5 | 28.1 | 1518.6 | 29.6 | 1700.8 | 19.5 | 1859.1 | 23.4 | 5.9 GB | 29 min | `make pnr-gfl_regs` |
| gfl_rs_syndrome | 11,711 | 0 | 0 | 1293.0 | 63.9 | 1766.0 | 47.0 | 1779.6 | 35.9 | 1968.0 | 34.2 | 5.3 GB | 42 min | `make pnr-gfl_rs_syndrome` |
| gfl_rs_ribm | 25,002 | 0 | 0 | 1481.2 | 42.2 | 2136.7 | 59.0 | 1866.1 | 26.4 | 2184.9 | 34.0 | 8.8 GB | 30 min | `make pnr-gfl_rs_ribm` |
| gfl_rs_roots | 7,077 | 0 | 0 | 1578.2 | 62.3 | 2129.0 | 69.9 | 1888.7 | 34.8 | 2182.3 | 36.7 | 3.5 GB | 17 min | `make pnr-gfl_rs_roots` |
| gfl_rx_lane | 14,369 | 0 | 0 | 447.2 | 42.9 | 2141.9 | 46.5 | 1368.9 | 24.2 | 2188.8 | 25.7 | 6.2 GB | 30 min | `make pnr-gfl_rx_lane` |
| gfl_rx_health | 7,551 | 0 | 0 | 1187.0 | 47.4 | 1679.6 | 45.8 | 1744.8 | 27.6 | 1976.3 | 29.0 | 3.0 GB | 71 min | `make pnr-gfl_rx_health` |
| gfl_reseq_release | 412 | 0 | 0 | 1132.7 | 36.9 | 2043.4 | 30.5 | 1425.4 | 26.1 | 2154.1 | 21.8 | 1.1 GB | 2 min | `make pnr-gfl_reseq_release` |

Every row comes from a complete `make pnr-<unit>` run from a clean start
under the present SDC, with two threads (PNR_CORES=2) beside one other
layout run and testbench builds. gfl_align and gfl_rx_health ran side by
side on the present RTL, with the last good counts of STATUS (al_cw_kept
and, in gfl_rx_health, the last good count of each lane). The machine was
busier for them than for the others (a load average of 7 to 37 against 3
to 14), which accounts for most of their longer wall times. The other units
ran on the release RTL, and their RTL has not changed since.

gfl_regs ran on the release RTL (gfl_regs with gfl_regs_events and its
gfl_regs_counter instances) with two threads and the dense pin settings of
syn/config.mk, and routes clean in five detailed routing passes. Its earlier
layout, on the RTL before the last design review fixes, passed as well
(15,166 cells).

### What the runs cover

Units that fit are laid out whole. The others are laid out by their
sub-blocks, each a module of the RTL that its unit instantiates, so one run
of a sub-block covers every instance of it (syn/README.rst, Sub-blocks).
gfl_spray, gfl_rx_extract, gfl_spray_ingress, gfl_replay and gfl_reseq hold
only the wiring between their sub-blocks.

| unit | laid out as | routed and passing | not routed |
| --- | --- | --- | --- |
| gfl_link_ctrl | whole | gfl_link_ctrl | |
| gfl_align | whole | gfl_align | |
| gfl_regs | whole, with gfl_regs_events and gfl_regs_counter | gfl_regs | |
| gfl_fec_enc | whole, LANE_ID 0 | | gfl_fec_enc, a miss after two attempts |
| gfl_rs_dec | gfl_rs_syndrome, gfl_rs_ribm, gfl_rs_roots, gfl_rs_forney | gfl_rs_syndrome, gfl_rs_ribm, gfl_rs_roots | gfl_rs_forney, and the decoder's own codeword buffer, queue and output stage |
| gfl_spray | gfl_spray_intake, gfl_spray_newbuf (4), gfl_spray_dispatch, gfl_spray_lane (8), gfl_spray_ctrl | | all five |
| gfl_rx_extract | gfl_rx_lane (8), gfl_rx_merge, gfl_rx_check, gfl_rx_loss with gfl_rx_thermo (3), gfl_rx_nak, gfl_rx_health | gfl_rx_lane, gfl_rx_health | gfl_rx_merge, gfl_rx_check, gfl_rx_loss, gfl_rx_nak |
| gfl_replay | gfl_replay_ctrl, gfl_replay_bank (4), gfl_replay_output, gfl_replay_nak | | all four |
| gfl_reseq | gfl_reseq_window, gfl_reseq_bank (4), gfl_reseq_release, gfl_reseq_slice (2) | gfl_reseq_release | gfl_reseq_window, gfl_reseq_bank, gfl_reseq_slice |
| gfl_top | its own gfl_reset_sync and the wiring between units | | gfl_reset_sync |

### Wide ports

The data path sub-blocks carry whole flits across their ports, from 2,895
port bits (gfl_reseq_slice) to 10,290 (gfl_rx_merge). Their first runs
stopped in pin placement, because a die sized for 30% utilization had 2,752
pin positions on M4 and M5 for the 4,784 port bits of gfl_spray_ctrl. The
units in SYN_WIDE_PORT_UNITS (syn/config.mk) now place pins on M4 to M7, and
where that is still too few the die side is set from the port count
(SYN_DIE_SIDE_<unit>, 0.02 um per port bit): 96 um for gfl_spray_ctrl, 128
um for gfl_spray_dispatch, 144 um for gfl_spray_lane and 208 um for
gfl_rx_merge.

### Misses and runs still to make

- gfl_fec_enc (31,130 cells) is a listed miss after two attempts, both
  before the third release. The better one left 9,933 violations after its
  first detailed routing pass, 4,185 of them M2 end-of-line keep-out, with
  the router at 13.1 GB (syn/README.rst, Encoder). It now gets the dense pin
  settings of gfl_regs, and a third attempt has not been made, because the
  machine did not have 13 GB free for the two hours the run needs.
- gfl_reseq_bank and gfl_replay_bank (2,302 and 2,554 cells, each with four
  fakeram7_256x256 macros placed by the flow's macro placer) were stopped in
  global routing to free the machine for the CI run. Global routing still
  had congestion after 15 of its 30 repair iterations, falling from 7,097
  and 7,283 overflowing edges after five iterations to 1,338 and 2,602, on
  the horizontal layers between the macros, where each bank's 1,920 write
  data bits fan out to four macros. Their dies were sized for 30%
  utilization of cells and macros (37,800 um2).
- gfl_spray_ctrl (10,123 cells at synthesis, die of 96 um for its 4,784 port
  bits) routed globally and was stopped in its second detailed routing pass
  for the same reason, after 1,282 violations in the first pass and 988 late
  in the second, with the router at 5.5 GB. The first attempts of
  gfl_spray_ctrl and gfl_spray_dispatch stopped in pin placement (Wide
  ports).
- Not yet run: gfl_rs_forney (37,935 cells), gfl_spray_intake (23,363),
  gfl_spray_newbuf (24,178), gfl_spray_dispatch (9,145), gfl_spray_lane
  (23,081), gfl_rx_merge (13,481), gfl_rx_check (21,601), gfl_rx_loss
  (24,117), gfl_rx_nak (38,790), gfl_replay_ctrl (21,715), gfl_replay_output
  (36,200), gfl_replay_nak (26,992), gfl_reseq_window (13,955) and
  gfl_reseq_slice (22,145). Each fits the machine on its own, going by the
  router's 8.8 GB for the 25,002 cells of gfl_rs_ribm, and each needs one to
  two hours with two threads when the machine is shared. Every one of them
  has a gate-level reset testbench that passes on its synthesis netlist
  (syn/README.rst, Gate-level check).
- gfl_rs_dec keeps its codeword buffer (three fakeregfile_128x64 macros), its
  codeword queue and its correction and output stage in the unit itself,
  beside its four sub-blocks, so that logic has no layout. gfl_top's own
  logic is the reset synchronizer.
- gfl_spray_ingress, gfl_spray, gfl_rx_extract, gfl_replay and gfl_reseq are
  wiring only, and their whole layouts (make pnr-<unit>) are too large for
  the machine: gfl_spray_ingress has 116,334 cells and the others 76,000 to
  250,000 (Synthesis).

### Gate-level checks

`make gls` runs in Icarus from unknown flop values, with the ASAP7 cell
models: the reset testbench of the routed netlist of every unit in PNR_UNITS
(a unit without one is named at the start and left out), and the RAM wrapper
check on both wrapper views. Each testbench runs on the
RTL first. The testbenches share their clock, reset and random run steps
through two include files in syn/gls, so each holds only what is particular
to its unit.

After the testbenches moved their shared steps into the include files, and
before routed netlists of that RTL were in the build, we ran `make gls` with
GLS_SYNTH_UNITS naming all eight units that had a reset testbench, each
on the netlist of its own `make synth-<unit>` inside that run. It passed all
18 checks (seed 1), which are the RTL and the netlist of each unit and the two
RAM wrapper views. The testbenches from before the include files gave the
same logs on the same netlists, apart from the file and line of the $finish
message (syn/README.rst, Gate-level check). `make gls-gfl_link_ctrl`,
`make gls-gfl_align`, `make gls-gfl_regs`, `make gls-gfl_rs_syndrome`,
`make gls-gfl_rs_ribm`, `make gls-gfl_rs_roots`, `make gls-gfl_rx_lane`,
`make gls-gfl_rx_health` and `make gls-gfl_reseq_release` pass on the routed
netlists of the layouts in the Layout table. A netlist run must end on the
same PASS line as its RTL run, with the same counts and output signature.
The reset testbenches of the sub-blocks not yet laid out pass on their
synthesis netlists (syn/README.rst, Gate-level check).

The last good counts of STATUS changed the ports of gfl_align,
gfl_rx_health, gfl_rx_check, gfl_spray_ctrl, gfl_spray_dispatch and
gfl_fec_enc, and their testbenches were updated with them. On that RTL,
`make gls-gfl_align` and `make gls-gfl_rx_health` pass on the routed netlists
of the new layouts, and the other four pass on their synthesis netlists, run
as `make gls-<unit>` with GLS_SYNTH_UNITS naming them (seed 1).

The synthesized gfl_rs_syndrome netlist used to leave one syndrome
bit unknown for the whole first codeword, where the RTL gave known values.
The cause was X pessimism of the cell models (synthesis had built that bit's
next value from the flop output twice, in two terms that cancel in logic), so
the syndrome register now has an asynchronous reset (396 cells in synthesis).

`make gls-top` runs top_traffic_pam4x8 (seed 1, random initial state) in
Verilator on tb_top with units replaced by their synthesis netlists in every
instance of both gfl_top. Each netlist is verilated once into a library of its
own and called from a wrapper that keeps the unit's name, ports and
parameters, and the encoder wrapper selects the netlist of its LANE_ID. Every
unit of gfl_top can be swapped this way, and GLS_TOP_UNITS names all of them
by default. gfl_top itself stays RTL, because gfl_top_checker binds to its
internal nets. Checkers bound into a swapped unit are left out.

It passed with gfl_link_ctrl, gfl_regs, gfl_align and the decoder's
gfl_rs_syndrome and gfl_rs_roots as gates (16 aligners and decoder
sub-blocks each), and its log matches the RTL run line for line apart from
timing lines. The build took 52 minutes with TOP_BUILD_JOBS=1 on a loaded
machine, its largest process was the Verilator front end at 1.6 GB, and the
run took 28 s. Inline, the same two decoder sub-blocks had taken the front
end past 7 GB. gfl_spray, gfl_rx_extract, gfl_replay, gfl_reseq, gfl_fec_enc,
gfl_rs_ribm and gfl_rs_forney stayed RTL, because their libraries could not
be built in the time we had (syn/README.rst, Top-level test on netlists).

We have since synthesized gfl_rs_ribm, gfl_rs_forney and gfl_rx_extract (at
eight lanes, 212,769 cells) on the present RTL, with the five units above.
The libraries are now compiled at -O0 in up to eight files. The five small
ones built that way took 65 s to 148 s each and at most 788 MB
(gfl_rs_forney), and gfl_rx_extract at eight lanes took 28 min 49 s at
3.7 GB. They waited for
memory beside the layout runs, and the testbench could not be built after
them in the time we had, so the test has not yet run with these three units
as gates (syn/README.rst, Whole decoder and extractor).

The combinational cells are the platform's models. The two flop cells that
synthesis uses come from syn/models/asap7_flops.v, because the platform's UDP
flop models change their output in the active region and race the flops that
sample them.

OpenSTA warns (STA-1111) that the FF library of the platform has timing
groups on its XOR2, XNOR2 and HA cells that the SS library lacks. We have not
checked which delays those arcs get at BC.

## Known issues

- Some ports still have bare widths instead of named ones: sp_ev_tx_flits of gfl_spray_ingress and gfl_spray_intake, the two-flit pairs between the sprayer, the replay buffer, the extractor and the resequencer (sp_rb_wr_valid, rb_rp_valid, sp_rb_rp_ready, new_pop, ex_peer_ack_valid, ex_peer_ack_strict, ex_rs_wr_valid and s1_valid of gfl_rx_merge), the error length of gfl_rs_ribm and gfl_rs_roots (err_len, verdict_count), and the ports of the bound checkers other than gfl_regs_checker and gfl_rx_health_checker. gfl_rx_health keeps local width names, now set from the shared ones.
- CNT_NAK_DROP is checked against a bound, not an exact count, because the specification drops a NAK at a full record queue without bounding how often that happens. Under the error rates of top_random_errors and top_reinit_errors the bound allows 25 to 75 drops where the design makes a few, so there the counter gets little more than a range check (Test plan, Reference model).
- The RX lane queues are two flits deep because the sprayer never sends two flits of one kind (DATA of one bank or NAK) in consecutive slots of a lane, and the RX merge pairs INIT flits (doc/architecture.rst, Slot alternation). That depth comes from a cycle model with random lane skews and kinds and a local search, not from a proof. top_one_bank_7lanes and top_one_bank_8lanes put replays of one bank on seven and eight lanes at 48 beats of skew and check at the ports that nothing but the spoiled flits is NAKed, replayed or lost. On seed 1, 568 (seven lanes) and 540 (eight lanes) of 768 chosen flits failed their CRC, each was replayed exactly twice, no other number was NAKed or replayed and every counter matched the model, but the ports cannot show the queue depth itself.
- Goodput over the range was first measured with STATUS_PERIOD at a reset value of 1024 cycles, where STATUS took 1.4% of an NRZ lane. Every grid point passed (all-NRZ rows 98.28% to 98.94%), but top_range_worst_nrz6_2us gave 97.94% in its shorter window and missed. The reset value is now 4096 (doc/interface.rst, INIT and STATUS flits), the named range tests pass with 0.9% or more to spare, and make range was run again on the new reset value (all 72 points 99.27% to 100.28%). The named range tests gave the same figures in the .ci/run of Measured results as in those runs, and the other goodput tests program their own STATUS_PERIOD, so their figures did not change. A figure within about 0.7% of the line can still depend on the window (doc/test_plan.rst, Goodput over the range).
- The five counterexamples of the replay pipeline model (Design review rows 31 to 35) are fixed by design and checked by the model and the bound checkers. Rows 31 to 34 each have a directed test (top_timeout_first_flit, top_recheck_waiting, top_ready_sees_beat, top_clear_delayed), but the ports cannot show that a waiting read was rechecked (row 32), which only the replay checker asserts.
- The link model is searched to a depth of 20 rules, not exhaustively, and checks no liveness. The replay pipeline model leaves out the output queue, stale acks and the ack timer's count (doc/protocol_model.rst).
- Mutants M13 (aligner), M32 (sprayer) and M26 (registers) survive their tests and are waived. M26 is proved equivalent by eqy on the present RTL (make mutants-eqy, not in CI), and M32 was proved on gfl_spray_ctrl before it spread the last good counts over STATUS, a change the proof has not yet been repeated on. With JOBS=2 on a machine loaded by other builds, M26 took 174 s on the split register file (gfl_regs with gfl_regs_events) and M32 took 4,667 s in its last run, because its gfl_spray_ctrl now splits into 12,248 partitions after the INIT fill of empty slots. M13 is waived as equivalent by reasoning only.
- M21 (a first NAK period one cycle longer after a flush) survived its first table test. The specification now places the start and end of the first NAK period after rst_n and after a re-initialization (doc/interface.rst, NAK flits), and top_nak_period_start, now the row's table test, checks them at B through NAK_PERIOD writes timed from those starts. make mutants kills the row there, on the RX NAK checker's a_nak_due_requested. The other rows that survived their first table tests (M04, M24, M27, M31, M34) are now killed by their table tests alone, as doc/test_plan.rst (Mutants) lists. Mutants M06, M07, M20, M23 and M28 left the table because their lines were rewritten.
- Mutants M44, M46 and M47 of the release window in gfl_spray_dispatch survive every test we ran them on and are listed in dv/mutants/known_survivors.tsv. M44 takes a far count equal to the framer's next count, which only a last count held over a full wrap of 4096 codewords could show. M46 removes the base step and M47 steps from 1024 codewords. Both act only after a restarted lane has waited that long, and top_restart_long_wait, which waits about 2,200 codewords, was not run on them. By our reasoning it would not kill them either, because without the step the window still holds every count sent since the restart until the wait nears 4096 codewords, and a step from 1024 still leaves the far count of the last round trip inside it. Killing M46 needs a wait of about 4096 codewords or a STATUS held over a count wrap (doc/test_plan.rst, Mutants).
- The decoder's formal proof is bounded at depth 28 at 5-beat codewords, which spans the first codeword's passage at the latency bound with four more queued behind it, but not the second codeword's latency bound or a correcting codeword that follows a correcting one.
- Each proof of make formal has a 600 s limit. With two jobs on a machine at a load of about 12 the target took 98 s and its longest proof (rs_dec) 57 s, but a run on a machine at a load of 15 to 20 had link_ctrl at 461 s, where a quieter run took 6 s, so a proof can still time out and fail the target on a busy machine.
- The replay buffer's proof leaves the NAK record scan open and proves the candidate check before a read against the holdoff bits as the unit holds them, but not how those bits are set, cleared and rotated, nor any ack timeout rule. The record queue and scan are proven apart (replay_nak) with free O, N and holdoff bits. The replay proof checks a replay's data against the flit written for its number only while that number has been written once since the flush (Test plan, Formal proofs).
- Each schema row's test is the candidate that killed it in the least CPU time in one timing run on seed 1 (doc/test_plan.rst, Choice of tests). The candidates were the row's own tests, the 14 top-level tests with the lowest CPU time and five to eight tests of its unit, not the whole suite. The 19 rows killed within 4 s were run on only 9 to 11 of their candidates, the timings are single runs on a machine loaded far beyond its cores, and the FEC units' rows keep their unit tests without a comparison. The schema build is most of the time of make mutants (1,424 of 1,558 s), so the test choice saves CPU time but little wall time.
- The CPU time of the top-level tests depends on the load of the machine far more than on the RTL. top_goodput took 92 CPU-seconds on the present RTL and 90 s on the commit before the sub-block splits of the sprayer's ingress, the replay buffer and the resequencer and the counter module of gfl_regs_events, run at the same time with the same goodput figures (make top_goodput). It took 146 s in the two-core .ci/run before those changes, and 494 s and 277 s in the two .ci/runs after them, which shared the machine with other work. The splits did not slow the simulation. Verilator inlines every new sub-block into gfl_top, the two models differ by 1% in code size, and a profile of top_traffic_pam4x8 shows no port copies. About 38% of its time goes to the 16 decoders (gfl_rs_dec, which is not inlined) and 39% to the rest of the two gfl_top. The model's code is about 21 MB, so we expect it to slow down most when layout runs and builds share the caches and memory bus, but we have not measured that. Keeping the lane units (gfl_align, gfl_fec_enc, gfl_spray_lane, gfl_rx_lane) out of line made top_goodput 11% slower, and -O2 in place of -O1 for the per-cycle code gained 3% for 9 more CPU-minutes of build, so the build settings are unchanged. .ci/run took 22 minutes on two cores beside one layout run (Measured results).
- gfl_top at eight lanes is synthesized from unit netlists (`make synth-full`), so nothing is optimized across unit boundaries, and it is timed before placement only. The figures of make synth-full come from the RTL before the last design review fixes and before the sub-block splits of the sprayer's ingress, the replay buffer and the resequencer, and the target was not run again on the release RTL: a run started on it was stopped after 45 minutes, still in the sprayer and extractor, to leave the machine to the CI run.
- Layout: gfl_link_ctrl, gfl_align, gfl_regs, gfl_rs_syndrome, gfl_rs_ribm, gfl_rs_roots, gfl_rx_lane, gfl_rx_health and gfl_reseq_release are routed and pass, with recovery and removal checked, and make gls passes on each routed netlist. All nine ran under the present SDC, which counts the minimum input delays from the earliest flop, gfl_align and gfl_rx_health on the present RTL with the last good counts of STATUS and the others on the release RTL, which has not changed in those units. gfl_fec_enc is a listed miss after two attempts (best 9,933 violations after one detailed routing pass). gfl_reseq_bank, gfl_replay_bank and gfl_spray_ctrl were stopped on their first attempt, and gfl_rs_forney and eleven more sub-blocks of the sprayer, the extractor, the replay buffer and the resequencer have not been laid out, so the layouts cover only part of the block (Layout, What the runs cover). The decoder's own codeword buffer, queue and output stage sit in gfl_rs_dec beside its sub-blocks and have no layout target.
- `make gls-top` has run with five units as gates (gfl_link_ctrl, gfl_regs, gfl_align, gfl_rs_syndrome and gfl_rs_roots). gfl_spray, gfl_rx_extract, gfl_replay, gfl_reseq, gfl_fec_enc, gfl_rs_ribm and gfl_rs_forney have not yet run as gates in it, although the target swaps them by default. The netlists of gfl_rs_ribm, gfl_rs_forney and gfl_rx_extract are synthesized on the present RTL and all eight libraries are built (gfl_rx_extract at eight lanes in 28 min 49 s at 3.7 GB), but the testbench was not, because the machine seldom had 8 GB of memory free beside the layout runs and the libraries were ready too late for its hour-long build. gfl_spray, gfl_replay, gfl_reseq and gfl_fec_enc were not synthesized for it, because their RTL is being restructured. tb_top fixes eight lanes, so a run at fewer lanes would need a lane parameter in tb_top. The unit wrappers pass inputs to the gates 1 fs late, which orders the library calls after the RTL flops of the same edge and is not a timing check. The two flop cell models are our own (syn/models/asap7_flops.v), because the platform's UDP flops race the RTL in Verilator.
- The PROTOCOL cause is raised in top_irq_errors by a test hook that adds a valid codeword onto the one carrying a chosen flit, so the far RX takes a well-formed replay 1536 numbers ahead of E, or the same flit with an ack past its N-1. The lane model has no hook of its own for this.
- top_irq_w1c_meet sees a W1C write meet its event only through irq, with one cause enabled and writes every two cycles. top_irq_w1c_last_bit places a write of the last enabled lane bit on the cycle in which another lane's lost-lock bit sets, but it times the write from delays it measures on the ports itself, because the specification does not fix the delay from the last valid beat to the loss of lock. The cover probe's meet_w1c point still treats IRQ_STATUS bit 2 as a W1C event bit of release 2.0.
- top_lock_loss_bad and top_lock_loss_uncorr check that the lane loses lock after the last spoiled marker or uncorrectable codeword reaches B and within 64 or 400 cycles of it, not to the cycle, because the specification does not fix the aligner's and decoder's delays. Through the loss they check delivery, the lock, error and re-initialization counters and the lane's uncorrectable count, but not CNT_LOST, CNT_DUP or the NAK and replay counters, which the reference model predicts only when no lane loses lock under traffic.
- The forgetting of the kept STATUS number is shown at the ports by top_status_forget and top_status_forget_in_init, but only well away from the INIT_GUARD + 1 boundary (no lane of B locked for about 760 and 5,300 cycles against 3,001), which the link control checker checks to the cycle, as the extractor checker checks the kept number against a shadow of the rule (a_status_kept).
- top_status_epoch_edge shows the STATUS number rule at the epoch change only at B's RX port. It lines a STATUS up with the INIT that changes B's stored peer epoch, both in slot 0 of codewords whose last beats are pinned, and takes the two flits to be taken after the same delay, which the ports cannot show. With the pinned beats held 60 cycles the delay from the port to B's LINK_STATUS varied from 18 to 28 cycles between rounds, because a spoiled codeword could still be in a pinned lane's decoder, and the rounds at 2 and 3 cycles disagreed with the rule. Held 150 cycles, the delay was 18 cycles in all nine rounds on seed 1, the test checks that it does not vary, and every round follows the rule (old epoch and kept number at 0 and 1 cycles, new epoch and no kept number at 2 and 3).
- Goodput with errors at the 1 us loop has little margin. Seed 1 of top_goodput gives 98.10% from A to B, about 0.5 point below what its replays and NAKs account for, and that gap has not been explained. Recovering a loss takes about two loops plus 60 cycles on the lanes (doc/test_plan.rst, Goodput, complete loop), and a full window of 1,024 flits lasts about 950 cycles, so the window starts to hold the TX once the complete loop under errors passes about 420 cycles. With the lane delay forced to 97 cycles, which gives a complete loop of 467 cycles under these errors, goodput with errors was 96.7% (A to B) and 95.9% (B to A) on seed 1. That run is not a committed test. The recovery path has not been shortened.
- The aligner's cover probe in the testbench sorts lock losses by cause from every decoder verdict, including the stale verdicts of codewords passed before a loss, which the aligner itself ignores. Only coverage sampling is affected.
- ex_local_last, the last good counts of gfl_rx_health by far lane ID, is the one unit output between the units that is not driven from a register. It leaves through the lane-by-ID mux so that it changes with the locked mask (doc/architecture.rst, Unit interfaces). Its path is the worst setup path of the unit's layout (1187.0 ps WC, make pnr-gfl_rx_health), and the top-level timing of make synth-full has not been run on it.
- A restarted TX lane is released by a STATUS whose last count for it names a codeword of the restarted stream (doc/interface.rst, Restarted lanes). A count of the old stream falls in the accepted range only when the STATUS that carries it is taken 4096 or more codewords of the lane after that codeword was sent. That needs a far RX lane that receives no beat for that long (over 139,000 cycles at PAM4) while a NOBEAT_TIMEOUT above that keeps it locked, and the lane would then be released early and the flits placed on it lost and replayed. No test reaches that case. When the far RX keeps lock through the restart, or its first correctable codeword after a relock has an all-zero lane field (lane 0, five NULL slots, count 0), which the last count leaves out, the lane waits for the next periodic STATUS, up to STATUS_PERIOD cycles (top_restart_kept_lock shows the first case, the second has no test). The restart tests run with one TX lane or all eight enabled on the eight-lane testbench, because tb_top fixes eight lanes, so no build with NUM_LANES 1 has been run.
