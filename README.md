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
| 32-phase 8-tap interpolator, generated coefficient table | Built |
| 10-tap bit-rate equalizer with 20-bit live taps and sign-sign LMS | Built |
| Compactor | Built, bit conservation proved at two lanes |
| Six radix-4 sliding-block Viterbi engines, postcoder | Built |
| Timing and gain loops, nine-slot loop, per-zone gains latched per attempt | Built; below target at 20 dB (known issues) |
| Acquisition: correlator with image removal, CORDIC, least-squares load, held-frequency decision | Built; acquisition failures above target (known issues) |
| Framer: sync search with tolerance, packets and causes, split sectors, loss of lock | Built |
| 8-beat skid buffer with overflow and ordering rules | Built |
| Servo estimator: 4 mark and 4 burst windows, shared MAC, two weight banks | Built |
| APB4 bridge, register file, C header, interrupts and cause counters | Built |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
the OpenROAD flow with ASAP7 for synthesis, Python 3.11 with NumPy and GNU
make. The floating-point reference receiver of the BER test uses NumPy only,
so SciPy is not needed.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Builds the benches and runs `dv/tests/tests.txt`; failures listed in `dv/tests/known_issues.txt` are reported but do not fail |
| `make formal` | SymbiYosys: compactor bit conservation, and the miter proofs of mutants 22, 38, 40 and 41 |
| `make mutants` | Applies each row of `dv/mutants/mutants.tsv` to a copy and runs its test |
| `make ci` | Lint, elaboration, tests, formal and mutants; this is the test command that CI runs (`.ci/run`, 14 minutes on eight cores) |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the test list (outside CI) |
| `make accept-uc1` | Use case one over 1,000 random sectors (`UC1_SEED`, `UC1_SECTORS`; outside CI, which runs four seeds of 32 sectors) |
| `make accept-ber` | Use case two, 2 million bits in zones 0, 7 and 15 against the floating-point receiver (outside CI, which runs two short points) |
| `make synth` | ASAP7 synthesis and slow-corner timing of the whole design, or of one unit with `SYNTH_TOP` and `SYNTH_F` (about 90 minutes whole, outside CI) |

## Measured results

Each figure names the make target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| ADC-to-bit latency, worst bit, reset zone table | 64 words | 60 to 63 words (preset phase), 60 to 64 words (closed loop, zone 0 at 64) | `make test` (`preset_zones`, `uc1_random`) |
| Loop delay, interpolator input to NCO update | 10 words or fewer | 9 words, bit-exact against the model | `make test` (`loop_response`) |
| Delay from the ADC capture edge to the NCO update | 10 words or fewer | 9 + DELAY: 11 to 21 words with the reset delays of 2 to 12, 14 in zone 0 (DELAY 5); above 10 words in every zone | `make test` (`loop_response`) |
| Use case one, 26 dB, all zones, ±0.4 %, random phase and gate | every bit once and correct | 4 seeds of 32 sectors pass; 8 and 6 of 1,000 sectors fail (seeds 1 and 2) | `make test`, `make accept-uc1` |
| Acquisition failures, 26 dB | under 1 in 1,000 | 1 of 256 (zone 0), 0 of 256 (zone 15) | `make test` (`acq_stats +acq_count=256`) |
| Phase and frequency error after the load, rms, 26 dB | 0.1 bit, 0.1 % | 0.025 bit and 0.037 % (zone 0), 0.023 bit and 0.033 % (zone 15) | `make test` (`acq_stats +acq_count=256`) |
| Acquisition at 20 dB, 256 attempts a point | reported | 90 failed (zone 0, 7 of them with no load), 14 failed (zone 15); 0.047 bit and 0.074 %, 0.031 bit and 0.059 % rms | `make test` (`acq_stats +acq_count=256`) |
| Timing jitter in Track, rms | 5 % of a bit | 26 dB: 1.75 %, 1.71 %, 1.27 % (zones 0, 7, 15); 20 dB: 2.2 % in zone 7, slips in zones 0 and 15 | `make test` (`track_jitter`) |
| BER against the floating-point receiver, 20 dB, preset phase, adaptation on | 1.3 times or less | 1.07 (zone 0), 1.22 (zone 7), 1.38 (zone 15) over 2 million bits | `make accept-ber BER_ARGS=+preset` |
| BER with the closed loops, 20 dB | 1.3 times or less | 11.5 (zone 0, the loop does not hold lock) | `make test` (`ber_point 2`) |
| Servo phase spread against the discrete ML bound | 1.2 times or less | 0.94 to 1.05 over eight seeds | `make test` (`servo_spread`) |
| Servo result latency | 16 words | 15 words | `make test` (`servo_wedge`, `tb_servo latency`) |
| Detector throughput | 8 bits a word, sustained | 8 bits a word | `make test` (`tb_det full_rate`) |
| RTL coverage | 90 % of lines and branches | 94.7 % of lines, 95.9 % of branches; 5 of 6 cover points hit | `make coverage` |
| Mutants | every row killed or proved, at most two waived | 30 killed, 2 waived, 22 and 41 proved equivalent, 40 proved equal up to the servo MAC inputs (the rest by argument), 38 caught only by a formal check | `make mutants`, `make formal` |
| Worst setup slack at 2.5 ns, slow corner, before placement | 0 ps or more | +211 ps, no failing endpoint | `make synth` |
| Worst hold slack, fast corner, before placement | 0 ps or more | +28 ps | `make synth` |
| Cells, whole design | 145,000 to 160,000 (plan estimate) | 469,994 cells, 38,129 flops, 60,138 um2 | `make synth` |

The whole-design synthesis was run on the design before the last retiming
of the loop filter, the NCO and the acquisition fit. Those changes moved
logic across existing registers, and unit runs of the changed units show no
failing register-to-register path, but `make synth` of the whole design has
not been rerun since. Timing after synthesis uses ideal clocks with no wire
load. Place and route has not been run.

## Known issues

Failing tests and their reasons are listed in `dv/tests/known_issues.txt`.
The open items are the following.

| Item | State |
|---|---|
| Use case one acceptance | `make accept-uc1` fails 8 and 6 of 1,000 sectors on seeds 1 and 2. Every failed sector slips after a load that left 0.11 to 0.15 % of frequency error, beyond the loop's pull-in, and most had a gate that rose before the preamble (next two rows) |
| Acquisition at 26 dB | `acq_stats +acq_count=256` fails 1 of 256 attempts in zone 0, against under 1 in 1,000, for the same reason |
| Loop gain range | The integral gain is at its largest code in most zones, so the loop pulls in only about 0.10 % (zone 0) to 0.14 % of frequency error after a load. Exponents that shift left would reach a damping of 1.0 and cut zone-0 slips of replayed loads from 20 to 3 in 256 (`dv/scripts/loop_gains.py --replay`); this needs a change to the specification |
| First window of a search | A gate that rises a few bits before the preamble puts the preamble's start into the first window, whose angle tilts the fit (about +0.03 % of frequency error in zone 0). A fit that leaves that window out was built and measured over 768 attempts a point: zone-0 failures at 26 dB fell from 2 to 1, but zone-15 failures at 20 dB rose from 43 to 97 because the fit loses a window, so it was not adopted |
| 20 dB operation | `track_jitter` slips in zones 0 and 15 and `ber_point 2` loses lock at 20 dB; the 20 dB figures are reported, as the specification asks, and the closed-loop BER target is not met |
| BER in zone 15 | 1.38 times the floating-point receiver against 1.3. The specified 8-tap, 32-phase interpolator at 1.03 samples per bit accounts for the loss (`dv/scripts/ber_float.py --breakdown`) |
| Last two data bits of a sector | With a pad of coded zeros, which the EPR4 target maps to silence, the last two data bits have half the minimum distance of an error event. The testbench writes such a pad; the specification leaves the pad pattern to the formatter |
| Interrupt test, random initial state | `regs_irq 2` stops at a zone-0 acquisition failure at 30 dB with the PR4 taps that its loss-of-lock event needs, before its flags are checked |
| Search restarted within eight words | A read gate that falls and rises again within the last window of a search keeps the previous search's find (tested); a second restart within those words, or a zone change between the fall and the rise, is not followed and has no test |
| Cover point | `LockSumSaturates_C` in the timing loop (a word sum of slicer errors above 2047, reachable only with a target of larger coefficients than PR4 or EPR4) is never hit, so `make coverage` fails; coverage is not yet part of `make ci` |
| Mutant 38 | Killed only by the formal check `make formal-servo-scale`; Verilator reads the out-of-range bit as zero, so no simulation test can see it |
| Cell count | About three times the plan estimate; no area work has been done |
| Place and route | Not run |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, each with its `.f` list; `rtl/nrc_top.f` lists the whole design |
| `dv/` | Reference model, testbenches, tests and test inputs, formal harnesses, mutant table |
| `doc/` | Interface specification, microarchitecture, verification plan, design review |
| `syn/` | Elaboration and synthesis scripts |
| `sw/` | C register header |
