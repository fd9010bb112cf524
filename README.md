# Nuoro-RDC

Nuoro-RDC is the timing-recovery and detection engine of a hard-disk read
channel, written in synthesizable SystemVerilog. It takes eight 6-bit ADC
samples per 400 MHz word clock, interpolates the bit-rate samples of zones
from 1.6 to 3.1 Gb/s, equalizes them to a programmable partial-response
target with sign-sign LMS adaptation and detects them with six sliding-block
radix-4 Viterbi engines. A framer finds the sync mark and delivers each
sector's bits with their equalized samples on AXI4-Stream. During servo
wedges a maximum-likelihood estimator measures clock-mark phase and burst
amplitudes and sends them on a result stream. Software controls the block
through APB4. The specification is `doc/interface.rst`.

## Block diagram

```
                         ┌──────────────► Servo estimator ─► result FIFO ─────────────► servo stream
 adc_data_i ─► Front end ┼─► Delay line ─► Interpolator ─► Equalizer ─► Compactor ─► Detector ─► Framer ─► Skid ─► m_axis
 vga_code_o ◄─ (DC, VGA) │   (0..12 words)     ▲  (8 lanes,   │ (LMS)                (6 Viterbi    (sync,    (8 beats)
 read/servo gates ───────┴─► Correlator ─► Acquisition       │                        engines)     packets)
                             (CORDIC, fit)     │   NCO ◄─ loop filter ◄─ slicer, MM and gain detectors
                                               └──► event queue ───────────────────────────────────────▲
 apb ─► APB bridge (pclk) ═► register file (clk) ─► configuration of every unit, status, interrupts ─► irq_o
```

## Features

| Feature | State |
|---|---|
| Front end: capture, DC estimate loop, VGA code and gain integrator | Built |
| Delay line of 0 to 12 words ahead of the interpolator, per zone | Built |
| NCO with per-word recurrence, 0 to 8 bits a word | Built, preset phase or closed loop |
| 32-phase 8-tap interpolator, least-squares table fitted to the channel (generated), 8-bit output | Built |
| 10-tap bit-rate equalizer with 20-bit live taps and sign-sign LMS | Built |
| Compactor | Built, bit conservation proved at two lanes |
| Six radix-4 sliding-block Viterbi engines, postcoder | Built |
| Timing and gain loops, nine-slot loop, per-zone gains with signed exponents, acquisition-to-tracking switch | Built; below target at 20 dB (known issues) |
| Acquisition: correlator with image removal, CORDIC, least-squares load that leaves out a first window holding the preamble start, refinement of the load from the windows after the find, held-frequency decision at the refinement | Built |
| Sequencer: defined outcome of every read-gate restart and zone write, at most eight attempts in flight | Built |
| Framer: sync search with tolerance and a guard after the load, packets and causes, split sectors, loss of lock, eight attempt records | Built |
| 8-beat skid buffer with overflow and ordering rules | Built, beat order proved |
| Servo estimator: 4 mark and 4 burst windows, shared MAC, two weight banks | Built |
| APB4 bridge, register file, C header, interrupts and cause counters | Built |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
the OpenROAD flow with ASAP7, Python 3.11 with NumPy and GNU make. The
floating-point reference receiver of the BER test uses NumPy only, so SciPy
is not needed. CI installs ccache from Debian.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Builds the benches and runs `dv/tests/tests.txt`. A failure listed in `dv/tests/known_issues.txt` is reported but does not fail the run when the test prints the failure text given in its line |
| `make coverage` | Builds the benches with coverage, runs the test list once on them and fails below 90 % of RTL lines or branches or on a cover point neither hit nor waived |
| `make formal` | SymbiYosys proofs of the design (compactor bit conservation, NCO phase range, skid beat order, step clamps) |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test, or the proof or formal check that the row names (`make formal-mutants` runs the proofs alone), and prints the counts |
| `make ci` | Lint, elaboration, coverage (which runs the test list once on coverage-built benches), formal and mutants, going on past a failed stage; this is the test command that CI runs (`.ci/run`, 24 minutes on eight cores shared with a synthesis and a layout run) |
| `make accept-uc1` | Use case one over 1,000 random sectors a run (`UC1_SECTORS`) for each seed of `UC1_SEEDS` and each mode of `UC1_MODES`: `spindle` keeps a zone's offset while the zone is read, `run8` reads each zone for eight sectors in a row with an offset of its own each, `preset8` does so with CTRL.PRESET_ON_READ set (outside CI, which runs four seeds of 32 sectors in `spindle` mode, one in each of the other two modes with `uc1_random`, and one of the PR4 target with `uc1_pr4`) |
| `make accept-acq` | `acq_stats` with 1,000 attempts at 26 dB in zones 0, 7 and 15, failing on any failed attempt, with the 20 dB figures reported beside them (outside CI, which runs 128 attempts) |
| `make accept-ber` | Use case two with the closed loops, 2 million bits in zones 0, 7 and 15 against the floating-point receiver, with failed sectors and jitter reported beside the ratio; `BER_ARGS=+preset` reads with the preset phase (outside CI, which runs two short points) |
| `make synth` | ASAP7 synthesis and slow-corner timing of the whole design, or of one unit with `SYNTH_TOP` and `SYNTH_F` (about 90 minutes whole, outside CI) |
| `make pnr` | Layout of each unit on ASAP7 at 2.5 ns with `syn/config.mk` and `syn/constraints.sdc`, then `make pnr-report`, which reads the routed units and fails on a miss or a missing report (outside CI) |

## Measured results

Each figure names the make target that measured it. The acceptance figures
were measured on the landed RTL with seed 1 unless a seed is named.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| ADC-to-bit latency, worst bit, reset zone table | 64 words | 60 to 63 words (preset phase), 60 to 64 words (closed loop over the 128,000 sectors of `make accept-uc1` below, zone 0 at 64) | `make test` (`preset_zones`), `make accept-uc1` |
| Loop delay, interpolator input to NCO update | 10 words or fewer | 9 words, bit-exact against the model | `make test` (`loop_response`) |
| Delay from the ADC capture edge to the NCO update | 10 words or fewer | 9 + DELAY: 14, 11, 13, 14, 15, 16, 16, 17, 18, 18, 19, 19, 20, 20, 21 and 21 words in zones 0 to 15 with the reset delays, measured in every zone at `vga_code_o` through the gain update of the disturbed word, which the specification places on the edge of its NCO update; above 10 words in every zone | `make test` (`loop_delay_zones`) |
| Use case one, 26 dB, EPR4, all zones, ±0.4 %, random phase and gate | every bit once and correct | 128,000 sectors: `run8` and `preset8` modes with seeds 1 to 48 (96,000, every sector with an offset of its own, PRESET_ON_READ clear and set) and `spindle` mode with seeds 1 to 32 (32,000). No sector slips and no mark is taken at a wrong index. 9 sectors have 2 to 4 wrong data bits: 5 that the floating-point receiver makes at the same bits on the same samples (channel noise at 26 dB) and 4 timing errors in Acquire at 0.06 to 0.14 bit of phase error (known issues) | `make accept-uc1` |
| Use case one, 30 dB, PR4, all zones | every bit once and correct | 32 of 32 sectors pass | `make test` (`uc1_pr4`) |
| Acquisition failures, 26 dB | under 1 in 1,000 | 0 of 1,000 in each of zones 0, 7 and 15 | `make accept-acq` |
| Phase and frequency error after the load, rms, 26 dB | 0.1 bit, 0.1 % | Load: 0.025 bit and 0.035 % (zone 0), 0.026 bit and 0.038 % (zone 7), 0.023 bit and 0.034 % (zone 15). After the refinement, at its slot: 0.024 bit and 0.022 % (zone 0), 0.028 bit and 0.025 % (zone 7), 0.032 bit and 0.025 % (zone 15), worst of 1,000 0.075, 0.090 and 0.088 % | `make accept-acq` |
| Acquisition at 20 dB, 1,000 attempts a point | reported | 115 failed (zone 0, 10 with no load), 36 (zone 7, 4 with no load), 21 (zone 15); load 0.047, 0.044 and 0.032 bit, 0.069, 0.071 and 0.060 % rms, refined 0.041, 0.048 and 0.046 % rms | `make accept-acq` |
| Timing jitter in Track, rms | 5 % of a bit | 26 dB: 1.52, 1.57, 1.60 % (zones 0, 7, 15); 20 dB: 2.36 % (zone 7), 2.57 % (zone 15), zone 0 slips (76.9 %) | `make test` (`track_jitter`) |
| BER against the floating-point receiver, 20 dB, preset phase, designed taps, adaptation inactive | 1.3 times or less | 0.665 (zone 0), 0.463 (zone 7), 1.265 (zone 15); 25, 1 and 2 of 489 sectors lost to the sync mark (a missed mark or a false one), reported beside the ratio | `make accept-ber BER_ARGS=+preset` |
| BER with the closed loops, 20 dB, adaptation on | 1.3 times or less, jitter 5 % | 3.6 (zone 0), 8.7 (zone 7), 41.7 (zone 15); jitter 0.131, 0.063 and 0.064 bit rms; 41, 2 and 3 of 489 sectors failed | `make accept-ber` |
| Servo phase spread against the discrete ML bound | 1.2 times or less | 0.94 and 0.98 (two seeds) | `make test` (`servo_spread`) |
| Servo result latency | 16 words | 15 words | `make test` (`servo_wedge`, `tb_servo latency`) |
| Detector throughput | 8 bits a word, sustained | 8 bits a word | `make test` (`tb_det full_rate`) |
| RTL coverage | 90 % of lines and branches | 96.9 % of lines, 96.5 % of branches; every cover point hit but `LockSumSaturates_C`, which is waived as unreachable | `make coverage` |
| Mutants | every row killed or proved, at most two waived | 66 rows: 46 killed by tests, 1 killed by a formal check, 19 proved equivalent by a tool, none waived, no survivor | `make mutants` |
| Whole design, setup slack at 2.5 ns (`clk_i` and `pclk_i`), WC corner, before placement | 0 ps or more | -21.3 ps, 23 failing endpoints: 2 within the correlator's CORDIC (-21.3 ps) and 21 on the start path from the front-end word through the slot part to the NCO's bit count (-19.4 ps); every other group meets, the next worst by +115.7 ps, and the clock crossings meet by +1,000.8 ps and +2,211.1 ps against their one-period bounds (known issues) | `make synth` |
| Whole design, hold slack, BC corner, before placement | 0 ps or more | +30.8 ps, no failing endpoint | `make synth` |
| Cells, whole design | 145,000 to 160,000 (plan estimate) | 445,863 cells, 37,125 flops, 57,211 um2 | `make synth` |

The area of each unit, with an estimate from its datapath, is given in the
design notes (`doc/design.rst`, section Area). The layout figures of each
unit are given in the following table. Setup slack is the worse of the WC
and BC corners after routing, and hold slack the worse of both.

| Unit | Setup WNS (ps) | Setup TNS (ps) | Hold WNS (ps) | DRC | Cells | Core (um2) | Utilization | Result |
|---|---|---|---|---|---|---|---|---|
| `nrc_det_engine` (one of six) | +337.4 | 0 | +27.7 | 0 | 24,307 | 7,423 | 41.2 % | Routed, met |
| `nrc_nco` | +247.4 | 0 | +29.0 | 0 | 6,573 | 1,781 | 41.1 % | Routed, met |
| `nrc_frontend` | +649.6 | 0 | +34.3 | 0 | 2,002 | 493 | 47.4 % | Routed, met |
| `nrc_skid` | +297.3 | 0 | +29.6 | 0 | 3,831 | 1,204 | 42.5 % | Routed, met |
| `nrc_compactor` | +979.5 | 0 | +32.3 | 0 | 1,054 | 283 | 43.5 % | Routed, met |
| `nrc_apb_bridge` | +973.2 | 0 | +28.5 | 0 | 750 | 184 | 50.7 % | Routed, met, both clocks at 2.5 ns |
| `nrc_acq_slot` | -121.1 | -18,462.1 | +23.2 | 0 | 7,075 | 4,898 | 16.6 % | Routed. Setup fails on paths from the `bit_count_i` input port through the end-of-Acquire compare to the `loop_o` output port, which the two port budgets leave 0.5 ns; register-to-register paths meet by +709.7 ps |
| `nrc_timing_loop` | | | | not routed | 38,973 (earlier RTL) | | | Not laid out in its current form. A run of an earlier version stopped in detailed route when the machine ran out of memory (+84.1 ps setup and +20.1 ps hold after the clock tree); its loop filter, which the refinement changed, is laid out alone (row below) |
| `nrc_framer` | +28.4 | 0 | +27.1 | 0 | 30,161 | 9,401 | 41.3 % | Routed, met |
| `nrc_acq_front` | -14.4 after global route | | +20.4 after global route | not routed | 99,067 | | 40 % | Placed, clock tree built and globally routed; detailed route not completed (it outgrew the machine's 23 GB in its first stage). The worst global-route path runs from the `room_plain_i` input port through the start enable to the correlator's lane phases, a path that in the whole design starts at a flop of the slot part |
| `nrc_regfile` | -296.7 | -8,078.2 | +37.4 | 0 | 42,820 | 10,946 | 47.3 % | Routed. Setup fails on paths from the `reg_addr_i` input port through the read select to the `reg_rdata_o` output port, which the two port budgets leave 0.5 ns (in the whole design both ends are bridge flops and the path meets); register-to-register paths meet by +1,125.9 ps |
| `nrc_delay_line` | +56.9 | 0 | +26.3 | 0 | 7,050 | 1,918 | 44.6 % | Routed, met |
| `nrc_det_dispatch` | +264.1 | 0 | +35.7 | 0 | 182 | 40 | 41.0 % | Routed, met |
| `nrc_det_postcoder` | +1,118.8 | 0 | +36.5 | 0 | 603 | 113 | 54.0 % | Routed, met |
| `nrc_det_merge` | +70.7 | 0 | +36.7 | 0 | 27,885 | 8,437 | 44.0 % | Routed, met |
| `nrc_loop_filter` (part of the timing loop) | +97.8 | 0 | +44.5 | 0 | 7,913 | 2,112 | 41.0 % | Routed, met (with the integrator hold after a start) |
| `nrc_acq_fit` (part of the acquisition front) | -73.4 | -1,110.3 | +28.5 | 0 | 43,317 | 11,676 | 43.1 % | Routed. Setup fails only on paths from the `win_count_i` input port through the origin select to the `origin_o` output port (0.5 ns between the two port budgets); register-to-register paths meet by +315.1 ps |
| `nrc_interp` | +190.9 | 0 | +30.9 | 0 | 25,788 | 7,192 | 40.8 % | Routed, met |
| `nrc_servo` | +50.7 | 0 | +23.7 | 0 | 46,328 | 12,646 | 42.2 % | Routed, met |
| `nrc_acq` whole, `nrc_equalizer` | | | | | | | | Not run |

## Known issues

Failing tests and their reasons are listed in `dv/tests/known_issues.txt`.
The open items are the following.

| Item | State |
|---|---|
| Use case one acceptance | Over the 128,000 sectors of `make accept-uc1` (three modes, see Measured results) no sector slips and no mark is taken at a wrong index, but 9 sectors carry 2 to 4 wrong data bits, so use case one is not met. Five are channel noise errors that the floating-point receiver makes at the same bits on the same samples (`uc1_random +keep_going +float_check`); over 30 million zone-0 bits at 26 dB the block makes 24 bit errors and the floating-point receiver 60 to 78. Four are timing errors in Acquire, which the floating-point receiver does not make: seed 23 of `run8` (zone 15, -0.143 bit at data bit 48), seed 31 of `run8` (zone 1, 0.068 bit) and seed 33 of `run8` and `preset8` (one written sector of zone 2, 0.058 bit), each after a load within 0.04 % and 0.03 bit. The detector noise that the acquisition proportional term passes into the step moves the phase there; the earlier acquisition sets gave one such error over seeds 3 to 50 of `run8` against three with the reset sets over seeds 3 to 48 (design notes, section Limits at 26 dB). Not mended |
| 20 dB operation | With the closed loops at 20 dB the BER is 3.6 to 42 times the floating-point receiver's and the jitter 0.06 to 0.13 bit rms, and `track_jitter` slips in zone 0. The Mueller-Muller S-curve falls to zero about 0.3 bit from the sampling point, and in zone 0 the EPR4 detector gain at 20 dB is a sixth of its 26 dB value, so the phase walks through the bit cells in Track in some sectors even after a good load. With adaptation on, the LMS taps also absorb part of the sampling offset. The 20 dB targets of use case two are not met |
| Acquisition at 20 dB | 115, 36 and 21 of 1,000 attempts fail in zones 0, 7 and 15, most after loads or refinements beyond the loop's 20 dB pull-in (the worst refined loads reach 0.14 to 0.18 %), 10 in zone 0 and 4 in zone 7 because no run of windows passed PRE_THRESH |
| Pull-in after a held load | A held load whose frequency is 0.14 % from the sector's own loses 6 of 224 sectors over zones 0, 1, 2, 7, 12, 13 and 15, and 71 of 224 at 0.18 % (`pull_in 1`, a listed failure); every sector is read at 0.10 %. The raised acquisition sets widen the pull-in limit from 0.08 to 0.12 % to 0.08 to 0.16 % by zone (design notes, section Pull-in after a held load), and the held decision at the refinement keeps the frequency that Acquire starts from within FREQ_TOL of the refined measurement, whose worst error over 12,000 loads was 0.125 %. A refined load beyond the pull-in of its zone can still slip |
| Late finds and the mark guard | A mark is taken only from 11 bits after the found index. The reset table leaves at least 12 bits with the read gate 8 bits late (`mark_room`), but a find delayed by weak first windows can leave the written mark inside the guard, and the sector then ends SYNC_MISS. `vga_agc_off_zone_write 1` loses such a sector of zone 1 after one of zone 13, whose VGA preset of 144 against 128 reaches the samples only after the first two windows (a listed failure) |
| Held take-back | With the reset FREQ_TOL of 512 (0.006 to 0.011 % of the step) a sector at the held frequency itself often rejects it, because the spread of the refined measurement is wider, so LOAD_HELD is then 0 and the loop starts from the refined measurement. The tests of the held decision take their expected outcome from the rule with the model's dF' |
| Tests of the mark guard | The exact zone-9 case with the mark 0xC6FD does not reproduce in this testbench. `mark_floor` keeps it and fails the earlier rule with the mark 0x5FDB, which matches this channel model's bits after a load with two errors, so what it shows depends on that model |
| Design review rows 25 and 29 | A start held past the 12-word delay test keeps the old delay (25), and the 8-bit interpolator output loses the lowest ADC codes under a DC offset (29). Neither is fixed, and neither has its test yet (`doc/design_review.rst`) |
| Design review rows 37 and 39 | After a restart, a load that lands by slot s + 8 (only with WIN_COUNT or RES_COUNT of 4 or less with 16-sample windows at DELAY 12, never with the reset table) still takes proportional terms of the cut attempt after it, 0.003 bit in the reviewed case (37). A resume takes the required phase from the taps at its attempt's start, so with ADAPT_EN on the resync load ignores the first part's adaptation, 0.073 bit for the reviewed tap change, worked from the formulas only (39). Neither is fixed, and neither has its test yet (`doc/design_review.rst`) |
| Event-queue room of split attempts | The model does not hold a start for room in the event queue. The specification states the spacing at which an attempt that can split is never held, and the tests keep it. A closer run of split attempts can be held by the block and not by the model |
| Detector-gain table | The reset tracking sets and acquisition integral gains were derived from the detector gains in the design notes, which were measured before `loop_gains.py` took the interpolator and equalizer rounding from `eq_taps.py`. The script now measures other values (zone 0, EPR4, 20 dB: 35.7 against 22.3) and gives other sets, which over `uc1_random` seeds 1 to 32 fail one sector more (a zone-3 noise error in Track) than the reset values (design notes, section Loop gains); the table and the reset sets have not been regenerated |
| Tone gain | Every window of a search applies its tone update after the find, so all of them correct the same gain error. With a tone gain of KT 3 and ET 4 a zone-15 search corrects it about five times over, and a held start that keeps the resulting VGA code can slip in Track (`split_limit` with that gain failed 50 of 300 seeds at 36 dB, and none after the gain was lowered to KT 1 and ET 5). The specification gives no limit on the tone gain |
| Stimulus of `timeout_wedge` | In about one case in 640 the random data ahead of the preamble is found as a preamble, so that case tests no timeout (seed 15, case 21). The listed seeds have no such case, and the test does not yet redraw one |
| Cover point | `LockSumSaturates_C` in the timing loop is unreachable: a word sum of slicer error magnitudes is at most 512 for any legal target, below the 2047 at which it saturates (waived with that reason) |
| Mutant draw | The interpolator and the correlator have two rows each, one short of the three rows a unit should have |
| Whole-design setup | `make synth` misses setup at 2.5 ns by up to 21.3 ps on 23 endpoints before placement: within the correlator's CORDIC (unchanged RTL, +71.9 ps in the previous synthesis) and on the start path from the front-end word through the slot part to the NCO's bit count (+101.1 ps before). The technology mapping of the flattened design moves group slacks by up to about 300 ps between runs of nearly equal RTL (design notes, section Whole design). Not fixed in the RTL |
| Area | The whole design is about three times the plan estimate. The equalizer and framer were reduced (sections Area and Excess of the design notes); the acquisition unit, the register file and a second slicer in the LMS unit are above their estimates and were not changed |
| Layout | Fourteen units are routed with no violation and met (`make pnr`): the detector engine, dispatch, merge and postcoder, the NCO, the front end, the delay line, the loop filter, the skid buffer, the compactor, the framer, the APB bridge, the interpolator and the servo estimator. The acquisition slot unit, the acquisition fit and the register file are routed with no violation but miss setup on paths from input ports to output ports of their unit runs, which the two port budgets leave 0.5 ns and which the whole-design run times between flops, with positive slack but for the start path through the slot part to the NCO (-19.4 ps, see Whole-design setup). The acquisition front (99,067 cells) reached global route at -14.4 ps setup and +20.4 ps hold, and its detailed route, run alone, outgrew the machine's 23 GB (over 21 GB in its first stage) and was stopped, so it has not been completed. The timing loop is not laid out in its current form (its loop filter is), and the acquisition unit whole and the equalizer are above what this machine routes. The framer, the register file, the acquisition fit and the acquisition slot unit were laid out from the landed RTL; units whose only change is the wider configuration and status structs (a REFINE field, LOAD_REFINED and the zone-change flag) were not laid out again. The compactor is laid out at its default parameters, which are those of the top |
| Gate-level checks | The synthesized netlist has not been simulated, and no run from X in Icarus has been made |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, each with its `.f` list; `rtl/nrc_top.f` lists the whole design |
| `dv/` | Reference model, testbenches, tests and test inputs, formal harnesses, mutant table |
| `doc/` | Interface specification, design notes, verification plan, design review |
| `syn/` | Elaboration, synthesis and layout scripts, flow configuration and constraints |
| `sw/` | C register header |
