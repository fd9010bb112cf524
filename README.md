# Nuoro-RDC

Nuoro-RDC is the timing-recovery and detection engine of a hard-disk read
channel, written in synthesizable SystemVerilog. It takes eight 6-bit ADC
samples per 400 MHz word clock, interpolates the bit-rate samples of zones
from 1.6 to 3.1 Gb/s, equalizes them to a programmable partial-response
target and detects them with six sliding-block radix-4 Viterbi engines. A
framer finds the sync mark and delivers each sector's bits with their
equalized samples on AXI4-Stream. Software controls the block through APB4.

## Block diagram

```
 adc_data_i ─► Front end ─┬─► Interpolator ─► Equalizer ─► Compactor ─► Detector ─► Framer ─► Skid ─► m_axis
 vga_code_o ◄─ (DC, VGA)  │      ▲ (8 lanes,                           (6 Viterbi   (sync,    (8 beats)
                          │      │  0..8 bits)                          engines)     packets)
 read/servo gates ────────┴─► Acquisition ─► NCO          event queue ─────────────────▲
                                   └──────────────────────────────────────────────────┘
 apb ─► APB bridge (pclk) ═► register file (clk) ─► configuration of every unit, status back
```

## Features

| Feature | State |
|---|---|
| Front end: capture, DC estimate loop, VGA code and gain integrator | Built |
| NCO with per-word recurrence, 0 to 8 bits a word | Built, preset phase or closed loop |
| 32-phase 8-tap interpolator, generated coefficient table | Built |
| 10-tap bit-rate equalizer | Built, 20-bit live taps |
| Compactor | Built |
| Six radix-4 sliding-block Viterbi engines, postcoder | Built |
| Framer: sync search with tolerance, packets, causes | Built |
| 8-beat skid buffer with overflow and ordering rules | Built |
| APB4 bridge and register file | Built, full map with two servo weight banks |
| Timing and gain loops: slicer, Mueller-Muller and gain detectors, nine-word loop | Built; acquisition performance below target (known issues) |
| Acquisition: correlator with image removal, CORDIC, least-squares load | Built; acquisition performance below target (known issues) |
| Split sectors, loss of lock, missing preamble | Built, under verification (known issues) |
| Equalizer adaptation (sign-sign LMS) | Built, under verification |
| Servo estimator and servo stream | Not yet built, `servo_tvalid_o` held low |
| Interrupts | Not yet built, `irq_o` held low |

## Use

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Python 3.11 with NumPy and GNU make.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make test` | Builds the benches and runs `dv/tests/tests.txt` |
| `make formal` | SymbiYosys proof of bit conservation through the compactor |
| `make mutants` | Runs the mutants of the enabled units |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the test list (about 8 minutes, outside CI) |
| `make ci` | Lint, elaboration, tests, formal and mutants; this is the test command that CI runs |
| `make synth` | ASAP7 synthesis and slow-corner timing of the whole design (about 40 minutes, outside CI) |

## Measured results

Measured results are listed with the make target that produced them.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| ADC-to-bit latency, worst bit, preset phase | 64 words | 57 words (zone 0) to 50 words (zone 15) | `make test` (`tb_top preset_zones`) |
| Sample-to-NCO delay | 10 words or fewer | 9 words, bit-exact against the model's nine-word loop | `make test` (`tb_top loop_response`) |
| Phase error after the preamble load, rms, 26 dB | 0.1 bit | 0.044 bit (zone 0), 0.096 bit (zone 15) | `make test` (`tb_top acq_stats`) |
| Frequency error after the load, rms, 26 dB | 0.1 % | 0.073 % (zone 0), 0.126 % (zone 15) | `make test` (`tb_top acq_stats`) |
| Phase and frequency error after the load, rms, 20 dB | 0.1 bit, 0.1 % | 0.085 bit and 0.128 % (zone 0), 0.159 bit and 0.189 % (zone 15) | `make test` (`tb_top acq_stats`) |
| Acquisition failures, 32 attempts per point | under 1 in 1,000 | 26 dB: 1 (zone 0), 6 (zone 15); 20 dB: 13 and 16 | `make test` (`tb_top acq_stats`) |
| Bit errors with the preset phase, PR4 taps, 26 dB | none | 1 in 73,728 bits (zones 0, 7 and 15); about 5e-5 in zone 0 over 737,280 bits; none with EPR4 taps | `make test` (`tb_top floor_preset`) |
| Timing jitter in Track, rms | 5 % of a bit | 26 dB: 1.6 %, 1.8 %, 2.8 % (zones 0, 7, 15); 20 dB: 3.5 % in zone 15, slips in zones 0 and 7 | `make test` (`tb_top track_jitter`) |
| Detector throughput | 8 bits a word, sustained | 8 bits a word over 23,996 words | `make test` (`tb_det full_rate`) |
| Compactor bit conservation at two lanes | proved | proved, unbounded (abc pdr) | `make formal` |
| Worst setup slack at 2.5 ns, slow corner, before placement | 0 ps or more | +438 ps (NCO), no failing endpoint | `make synth` |
| Worst hold slack, fast corner, before placement | 0 ps or more | +31 ps | `make synth` |
| Cells, whole design | 145,000 to 160,000 (plan estimate) | 286,728 cells, 23,114 flops, 36,808 um2 | `make synth` |
| Mutants | every row killed, at most two waived | 25 killed, 2 waived, 3 survive (known issues) | `make mutants` |

The synthesis figures were measured on the design before the timing loop and
acquisition were added, and `make synth` has not been rerun since. Timing
after synthesis uses ideal clocks with no wire load, so placement will take
part of the margin. Place and route has not been run.

## Known issues

| Item | Reason |
|---|---|
| Cell count above the plan estimate | The detector (about 170,000 cells), equalizer (75,000) and framer (39,000) are larger than planned; no area work has been done yet |
| `make synth` runtime | About 40 minutes for the flat design, so it runs outside CI |
| Use case one | `uc1_random` has bit errors at 26 dB in every zone: the load leaves a frequency error (0.07 to 0.13 % rms) with a phase error of the same sign, and the phase passes 0.1 bit before the nine-word loop responds. PR4 at PW50/T 2.0 makes bit errors from a static phase error of 0.05 bit |
| PR4 noise floor | `floor_preset`: the PR4 taps leave bit errors with the preset phase at 26 dB, most in zone 0 where each bit carries the noise of two samples. EPR4 taps have none and tolerate twice the phase error |
| Loop gain range | KI is at its largest code (255, EI 0) in every zone and KP nearly so in zones 0 to 6, so the loop cannot pull a frequency error in before Track (`dv/scripts/loop_gains.py`) |
| Jitter at 20 dB | `track_jitter`: sectors slip in zones 0 and 7 at 20 dB |
| Beats off the model at low SNR | `tb_top acq_stats` seeds 4 and 6 stop in zone 0 at 20 dB on beats whose equalized samples differ from the model by one LSB in one to three neighbouring lanes (seed 4: beat 4869, word 47157; seed 6: beat 5777, word 57454). With the earlier gains seeds 4 to 8 and `uc1_random +seed=2 +keep_going` stopped the same way |
| Acquisition failure rate | `acq_stats`: 1 of 32 (zone 0) and 4 of 32 (zone 15) at 26 dB, 13 and 11 of 32 at 20 dB, against a target of under 1 in 1,000 |
| Load deadline at the top rate | `gate_sweep` stops at one bit error 440 bits into the data of its second sector (phase error 0.045 bit, the PR4 floor), before the load deadline of the late gates is checked |
| Held frequency across a 0.8 % step | `two_sectors_offset`: a sector at -0.4 % after one at +0.4 % misses sync, because the held frequency is loaded and the loop cannot pull 0.8 % in time |
| Timeout outcome | `no_preamble`, `gate_drop_acquire`: a timed-out attempt gives SYNC_MISS where the specification says NO_PREAMBLE |
| Framer and acquisition file size | `nrc_framer.sv` (1,229 lines) and `nrc_acq.sv` (769 lines) are past the 600-line split rule and are to be split |
| Split sectors at the top rate | The resync load deadline in zones above 10 has no test yet |
| CORDIC pipeline stages | Each of the three stages holds about six dependent adders, above the three-level rule, so 2.5 ns is at risk; the current design has not been synthesized |
| Equalizer adaptation, servo estimator, interrupts | Not yet built |
| Place and route | Not run |
| Mutants 7, 22 and 32 survive | Row 7 reads an array out of range, which Verilator wraps, so no simulation can see it. Row 22 changes a reset value that the first beat after reset always overwrites. Row 32 needs a sync miss ended by a read-gate fall after the whole window, which no test makes yet |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, each with its `.f` list; `rtl/nrc_top.f` lists the whole design |
| `dv/` | Reference model, testbenches, tests, formal harness, mutant table |
| `doc/` | Interface specification, microarchitecture, design review |
| `syn/` | Elaboration and synthesis scripts |
| `sw/` | C register header |
