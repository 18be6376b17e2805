# Marettimo-PTP

Marettimo-PTP is an IEEE 1588 timestamping and servo core for 25GbE switch
ASICs. It sits between the MACs and the PCSs of up to eight ports, timestamps
every PTP event frame in both directions with DDMTD phase detection, pairs the
reference port's messages into offset and mean path delay, and closes a
frequency loop (through the board PLL's fractional frequency word) and a time
loop (on its own time of day). The RTL is Verilog-2005, and the testbench and
checkers are SystemVerilog.

```
            rx_clk[p]                    clk
 PCS RX ──► mto_rxts ─────────────────────────────────► MAC RX
            parser, SFD, FCS │ SFD items, results
                             ▼
 hclk ──► mto_ddmtd ──► phase trackers ──► merge ──► RX records ──► mto_regs ◄──► APB4
             │ frequency detector            ▲                         │ config, status, irq
             ▼                               │ TOD history             ▼
          mto_servo ◄── mto_exch ◄── RX and TX records            mto_tod ──► pps, per_out,
             │  FFW valid/ready                                     ▲        TOD bus
             ▼                                                      │ lookahead
            PLL                MAC TX ──► mto_txts ──► PCS TX ──────┘
```

## Features

- Parameters: `NUM_PORTS` 1 to 8, `DDMTD_LOG2N` 10 to 16, `TS_FIFO_DEPTH` 8 to 64.
- 64-bit XGMII-coded MII per port in both directions, start on lane 0 or 4,
  fixed pass-through latency (2 RX cycles, 13 TX cycles).
- PTPv2 over Ethernet, IPv4 and IPv6 UDP with zero to two VLAN tags, any
  field straddling a word, FCS check, status codes for bad FCS, aborted,
  runt and malformed frames.
- RX timestamps from the coarse-fine merge of a DDMTD phase tracker and two
  Gray core-cycle counters, TX timestamps from the TOD lookahead, lane and PHY
  latency correction, record FIFOs with conservation counters.
- Exchange of Sync/Follow_Up (two-step) or one-step Sync with
  Delay_Req/Delay_Resp, a table of four outstanding Delay_Reqs answered in
  any order, filtering by domain, identity and generation, outlier gates with
  seeding and re-seeding, and a candidate channel that qualifies a second
  reference on its own port.
- Servo: FLL acquisition, phase lock, alignment of the TOD to the clock grid,
  time loop with slew and rate trim, lock and aligned status, holdover,
  bumpless gain change, switchover to a qualified candidate, FFW valid/ready.
- Reconfiguration while locked: a latency or asymmetry re-trim, or a
  switchover, becomes a pending step that the TOD drains at part of the slew
  limit while every timestamp carries the part still to come, so the offsets
  stay continuous.
- TOD with rate trim, bounded slew, pending step, commanded step, PPS and a
  periodic output.
- APB4 registers with shadow and active banks, one commit per epoch, range
  checks, interrupts, and a generated C header (`sw/mto_regs.h`).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL and `.f` file lists (`rtl/mto.f` is the whole design) |
| `dv/` | unit testbenches (`dv/unit`), closed-loop testbench (`dv/tb`), reference model (`dv/model`), bound checkers and coverage groups (`dv/checkers`), proof harnesses (`dv/formal`), macro models, test lists (`dv/tests`), mutant table |
| `doc/` | user guide, interface, register table, specification, verification, design review, implementation |
| `syn/` | structural and crossing checks, synthesis, unit layout and timing scripts, SDCs |
| `sw/` | C register header, generated from `doc/registers.csv` |
| `scripts/` | register generator, mutant draw and runner, step timer, coverage summary, DDMTD tracker step model |

## Make targets

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the three shipped builds, then the Verible format and 100-column check on every hand-written file in `rtl/` |
| `make test` | every unit testbench and the closed-loop CI tests (`dv/run_tests.sh`), with the units of `dv/tests/unit_subsets.txt` run as their subset and the benches named in `UNIT_O0` of the Makefile compiled at `-O0` |
| `make elab` | Yosys reads the whole design and finds no latch, loop, undriven or multiply driven net |
| `make cdc` | Yosys lists every clock-domain crossing of the default build by kind and fails on one that ends in no synchronizer or named bounded crossing |
| `make cdc-all` | the same check on the three shipped builds, outside CI |
| `make formal-ci` | the SymbiYosys proofs that finish within minutes, with their covers and planted faults (`dv/formal`) |
| `make formal` | every proof, outside CI |
| `make unit-<name>` | one unit testbench, `dv/unit/tb_<name>.sv` |
| `make top-<test>` | one closed-loop test from `dv/tests/ci_tests.txt` or `dv/tests/long_tests.txt` |
| `make regs` | regenerates the register files from `doc/registers.csv` |
| `make pcap-check` | writes the one-step frames of `unit-txts` to a pcap file and compares tshark's decode with the model |
| `make mutants` | runs every mutant of `dv/mutants/mutants.csv` that has a result (49 live rows) on copies under `build/mutants`; `MUTANT_ARGS=--pending` adds the rows not yet run |
| `make long` | parameter-range and resolution runs of `dv/tests/long_tests.txt`, the full runs of the units in `dv/tests/unit_subsets.txt` and `make cdc-all`, outside CI |
| `make ddmtd-model` | a model of the DDMTD tracker after frequency steps over every offset in range at N = 10, 14 and 16, printing the error bounds the specification quotes, outside CI (about 45 s) |
| `make coverage` | line, branch, toggle and covergroup coverage of the unit benches and CI tests, with a summary per unit, outside CI |
| `make synth` | ORFS synthesis for ASAP7 with the units kept as hierarchy, and OpenSTA timing at both corners, outside CI; `SYNTH_CONFIG=P1_N10_D16` synthesizes that build of `dv/tests/ci_tests.txt` into `build/synth_P1_N10_D16` |
| `make gate` | the netlist of `make synth SYNTH_CONFIG=P1_N10_D16` from X in Icarus through every reset, checking that every control output is known, then `reconfig_gain` on the same netlist in Verilator (`doc/verification.rst`, Netlist simulation), outside CI |
| `make synth-flops` | flop bits per unit from a coarse Yosys run of the default build, outside CI |
| `make layout UNIT=<unit>` (`make pnr`) | ORFS place and route of one unit at one port, N = 14 and depth 8, then the sign-off timing and checks, which fail on any negative slack or bound, DRC, antenna, slew, capacitance or fanout violation or unrouted net, outside CI |
| `make layout-report` | one table over every unit that was laid out, with hold buffers, clock insertion delay and the sampler skew, failing when a unit misses; `make layout-sta UNIT=<unit> RETIME=1` times a routed unit again under the constraints of the checked-out commit |

`.ci/run` installs tshark and ccache if needed and checks that `make regs`
leaves the generated register files unchanged. It then runs `make lint` and
`make elab`, then `make cdc` and `make formal-ci` side by side, with the
proof tasks run `FORMAL_JOBS` at a time (every core by default), then
`make test` and `make mutants`, each on every core, and last
`make pcap-check`. The compiler cache is kept in the build folder, so every
run starts cold and a mutant build recompiles only the files its changed line
reaches.

## Measured results

Every figure below was measured by the make target named with it. The
closed-loop tests run with a 5 us fiber each way, 5 ps rms recovered-clock
jitter and a Sync every 5.3 us, and score every record read after the aligned
status is set. CI runs every `top-*` and `unit-*` target of the table that is
not a `make long` run as a pass or fail check, and the figures of those rows
come from the CI run of commit 8d9c859. The `make long` runs (marked L) ran to
their end on commits 7f2f3f0 to cb2e27f, except the full `unit-exchm` run,
which ran again on commit 11fe854. The RTL changes after cb2e27f were not run in
`make long` apart from that unit run. They move the address decode and the
outlier gates into modules of their own, add resets to idle control flops,
rename valid-qualified ports and name literal widths (each proved equivalent
with Yosys or eqy), move the Gray copy synchronizers from `mto_rxts` into
`mto_ddmtd`, stage the RAM read data of `mto_sync_fifo`, and trim the parse
result that `mto_rxts` carries to the fields its consumers read, and let the
two exchange channels share one difference pipeline (checked by the exchange
unit benches and the CI tests, not proved equivalent). `make synth` (marked S)
ran on commit 3baead0, after them.
`make gate` (marked G) ran on the netlist of commit 1d15924 with the
testbenches of commit 58d489c.
The registered switchover and later product start of `mto_servo` and the
tracker's `fdet` check came after all of these. Of the `make long` runs,
`top-lock_p20_2step_p1_n16_d8` and `top-lock_m20_2step_p1_n16_d8` ran again
on commit 3e4ae15 and gave the figures of their rows below (locked 14.6 and
9.06 ms, aligned 64.8 and 15.8 ms), and `unit-ddmtd` in full passed with 126
of 126 checks. The other long runs were not repeated.
`top-linerate_p8_n10_d64` ran again on commit fa5ec1d, whose register file
model leaves the macro read data random whenever it is not read, and passed
with 68 of 68 records per port and direction.

| Measurement | Target | Result | Make target |
|---|---|---|---|
| Lock from +20 ppm, two-step master, N = 10 | | locked 233.6 us, aligned 288.6 us after enable | `top-lock_p20_2step` |
| Periodic output against the master, mean / peak | 100 ps / 400 ps | -0.01 ps / 4.36 ps over 782 edges | `top-lock_p20_2step` |
| PPS against the master at the second boundary | 400 ps | -0.04 ps | `top-lock_p20_2step` |
| RX and TX timestamps against the true SFD instant | 50 ps for 99.9 %, never 200 ps | none beyond 50 ps, peak 8.3 ps, 2.2 ps and 1.8 ps rms | `top-lock_p20_2step` |
| Lock from +20 and -20 ppm at N = 14, four ports (L) | as above | aligned 9.10 and 5.75 ms, PPS -9.6 and -0.7 ps, periodic peak 12.6 and 15.2 ps, timestamps peak 11.0 ps | `top-lock_p20_2step_p4_n14_d16`, `top-lock_m20_2step_p4_n14_d16` |
| Lock from -20 ppm at N = 16, one-step and two-step master (L) | as above | aligned 23.3 and 15.8 ms, PPS -3.8 and -4.6 ps, periodic peak 6.6 and 32.2 ps, timestamps peak 5.7 and 27.8 ps | `top-lock_m20_1step_p1_n16_d8`, `top-lock_m20_2step_p1_n16_d8` |
| Lock from +20 ppm at N = 16, two-step and one-step master (L) | as above | locked 14.6 and 14.9 ms, aligned 64.8 ms after enable, PPS 9.4 and 9.0 ps, periodic peak 9.4 and 10.1 ps, timestamps peak 7.3 and 7.0 ps | `top-lock_p20_2step_p1_n16_d8`, `top-lock_p20_1step_p1_n16_d8` |
| Lock at P = 8, D = 64, N = 16 from +20 and -20 ppm (L) | as above | locked 14.6 and 9.06 ms, aligned 64.8 and 15.8 ms after enable, PPS 9.4 and -2.7 ps, periodic peak 9.4 and 32.2 ps, timestamps peak 7.3 and 27.8 ps | `top-lock_p20_2step_p8_n16_d64`, `top-lock_m20_2step_p8_n16_d64` |
| Lock at P = 1, D = 8 and at P = 8, D = 64, N = 10 (L) | as above | both aligned 288.6 us, timestamps peak 8.3 ps | `top-lock_p20_2step_p1_n10_d8`, `top-lock_p20_2step_p8_n10_d64` |
| RX timestamps with the RX edge held on and swept across a core edge, N = 14 (L) | 50 ps / 200 ps | 8,850 on the reference clock (5.6 ps rms, peak 13.6 ps), 3,744 on port 1's own clock (7.8 ps rms, peak 14.6 ps), 70 TX (peak 11.8 ps) | `top-merge_edge_n14` |
| RX timestamps with the RX edge held within 10 ps of a core edge and swept, N = 14, loops preset | 50 ps / 200 ps | 2,629 on the reference clock (2.4 ps rms, peak 4.2 ps, 2,061 within 10 ps of a core edge), 1,130 on port 1's own clock (peak 3.4 ps) | `top-merge_preset_n14` |
| RX timestamps after frequency steps of the core or RX clock with a valid phase, N = 10, 14 and 16: 9 whole-cycle aliases, 2 large and 2 small steps, 11 steady ports | no fine record beyond 200 ps from two beat periods after the step, `ph_ok` down within two and back within five beat periods (plus `DGL_WIN` + 200 cycles) | 86 of 86 checks passed on commit 3e4ae15; every alias clears `ph_ok` 1.92 to 2.01 beat periods after the step and sets it again 4.90 to 5.01 beat periods after it; small steps peak at 284 ps, steady ports at 28 ps with none beyond 50 ps; the tracker without the `fdet` check fails every alias case, up to 1.9 ns | `unit-ddmtd_step` (CI runs its `+short` subset) |
| One-step editor latency, edited or not | identical | 13 cycles for every start and terminate word, 21,001 words | `unit-txts` |
| Edited frames decoded by tshark against the model | all fields | 2,553 frames, 0 mismatches | `pcap-check` |
| Records of a random malformed TX stream (runts, lost terminates, back-to-back SOFs, error characters) | each record its own frame's TOD | 4,000 frames, every record correct, counters balanced | `unit-txts` |
| Record conservation at line rate, bursts on every port in both directions (L) | exactly one record each | P = 1 / D = 8: 20 of 20 per direction at N = 10 and at N = 16 after alignment from +20 ppm; P = 8 / D = 64: 68 of 68 per port and direction at N = 10 and at N = 16 after alignment from -20 ppm; overflow drops exactly as predicted (13 at D = 8, 69 at D = 64) | `top-linerate_p1_n10_d8`, `top-linerate_p1_n16_d8`, `top-linerate_p8_n10_d64`, `top-linerate_m20_p8_n16_d64`, `top-linerate_overflow_p1_n10_d8`, `top-linerate_overflow_p8_n16_d64` |
| Reconfiguration while locked: gain, asymmetry, RX and TX latency, switchover, refused commit, commit at a reference loss, rollover during a slew, FFW rate limit reached | no TOD step, at most `SLEW_MAX` per epoch, FFW within `FFW_DMAX` | largest TOD move 8.01 ns per epoch against a 16.01 ns bound, every phase-locked FFW equal to the model, TOD within 5 ps of the plant after settling, FFW held at a 0.179 ppm limit in 22 locked epochs | `top-reconfig_*` |
| Loss of the reference per cause (link, stopped RX clock, frequency out of range, missing phase samples, exchange timeout) | holdover at the rule's epoch, FFW held, clean return | every holdover at the epoch of the rule, held FFW equal to the average, trim frozen, relock and realign within 100 us | `top-loss_*` |
| Exchange faults from the master (ten kinds) | counted, interrupt raised, lock held | every count and interrupt as the model expects, TOD peak 6.0 ps, FFW steps at most 0.34 of the limit | `top-exch_faults_2step` |
| Delay_Reqs at more than twice the round-trip rate, answers late and lost | lock held, table counts as the model | 135 Delay_Reqs, 11 evictions and 1 expiry as expected, lock and alignment held | `top-dreq_rate_2step` |
| Pending step exports and drain, exact against a model | exact | 719,973 checks, 0 failed | `unit-tod` |
| Delay_Req table, offset age and candidate channel against the reference model | bit-exact | 13,755 directed checks on commit 11fe854; 335 checks on 24 random streams of 100,000 cycles (L), of which CI runs 4 streams and 295 checks | `unit-exch`, `unit-exchm` |
| Cells, default build (4 ports, N = 14, depth 16) (S) | | 453,760 cells, 81,348 flops, 66,375.5 um2, of which the four `mto_rxts` take 33.2 % and the four `mto_txts` 26.8 % (table per unit in `doc/implementation.rst`) | `make synth` |
| Worst setup slack at the slow corner: clk / hclk / rx_clk (S) | >= 0 | +712.1 ps / +63.6 ps / +46.6 ps | `make synth` |
| Mutants: killed / proved equivalent / waived, of the 49 live rows | at most 2 waived | 43 / 5 / 1, with 8 rows gone; M43 is killed by the editor checker's `a_edit_state` and M03, whose line was reformatted, was run again on commit 4598fae; the exchange rows were run again on commit 2106eb4 and M04, M09 and M35 on commit 11fe854, and M50 and M51 were killed on commit f7d1a82 (`scripts/mutants.py run`) | `make mutants` |
| Proofs by induction: record FIFO conservation and order, TX record conservation, RX record conservation from the result crossing, RX items and results from each taken SOF to the crossings, word synchronizer, active bank snapshot and APB completion, TOD advance, TOD delay line and slew share bound | pass, each planted fault caught | all pass; every planted fault caught, those of the register block only by the induction step | `make formal-ci` |
| Proofs by induction: async FIFO, one-step editor pass-through and edited octets, M43 output equivalence | pass | all pass | `make formal` |
| Clock-domain crossings, three shipped builds | none outside a synchronizer or a named bounded crossing | 0 unlisted, and the same 67 crossing ends in each build once the port index is left out; a planted raw-pointer compare is caught | `make cdc-all` (CI runs `make cdc` on the default build) |
| Line and branch coverage of the RTL | 90 % | 100 % of the lines (513 of 513) and of the branches (948 of 948) with 18 listed exclusions, 174 of 174 covergroup bins, 94.9 % of the toggle points of the unit testbenches, from the first whole run over the 35 CI tests and the 11 unit testbenches (`tb_ddmtd` and `tb_exchm` as their CI subsets), RTL of commit 7ce29ac, testbenches of commit 2acf8b0 | `make coverage` |
| Flop bits, default build | | 83,676 on commit 3baead0 (86,188 after the parse result trim and 86,716 before it) | `make synth-flops` |
| Netlist from X in Icarus, build `P1_N10_D16` (G) | every control output 0 or 1 from its start point | passed: 190,902 cells, 35,731 flops, no macro; 0 X samples over 4,136 `clk` and 4,136 `rx_clk` cycles after resets held three cycles; Icarus build 7.6 s, run 93 s; synthesis 4.3 min wall, 0.94 GB peak | `make gate`, `make synth SYNTH_CONFIG=P1_N10_D16` |
| `reconfig_gain` on the netlist of `P1_N10_D16` in Verilator (G) | the test's own checks | failed, see known issues; Verilator build 11.7 min wall (18 min CPU), 4.9 GB peak in Verilator | `make gate` |
| Unit layout at one port, N = 14, depth 8 | setup and hold >= 0 at both corners, 0 DRC, every net routed | all seven units signed off with this release's sign-off, `mto_ddmtd` on commit 9753a06, `mto_servo` on commit ff1ccc7 and the other five on commit dc02a19: worst setup +37.7 ps (`mto_tod`), worst hold +7.6 ps (`mto_ddmtd`, `rx_clk`, fast corner), 0 DRC, 0 unrouted nets, 0 antenna, slew, capacitance or fanout violations | `make layout UNIT=<unit>`, `make layout-report` |
| DDMTD sampler skew, `mto_ddmtd` unit layout | T/512 (5 ps) at both corners | -0.8 ps at both corners, commit 9753a06 | `make layout UNIT=mto_ddmtd`, `make layout-report` |
| CI wall time, 8 cores | 45 min | 17 min on six cores (`taskset -c 0-5`), commit 49f56f7, clean clone, empty HOME, machine otherwise idle: lint and structure 0.3, crossing check and proofs side by side 1.6, tests 8.2, mutants 6.7 (49 rows), capture check 0.2; all 47 test targets, 49 mutant rows (43 killed, 5 proved equivalent, 1 waived), 9 proofs, the crossing check and 2,553 pcap frames passing. Only documents changed after that commit | `.ci/run` |
| CI wall time, 2 cores | 80 min | 96 min on commit ed85f52 (`taskset -c 0,1`, empty HOME), with a layout, other builds and for its last 30 min a six-core CI run on the other cores: lint and structure 0.8, proofs with the crossing check beside them 9.3, tests 50.1, mutants 35.0 (47 rows), capture check 0.2 | `taskset -c 0,1 .ci/run` |

Synthesis is before placement (ideal clocks, no wire load). At this size the
block is placed and routed unit by unit with one port and a record FIFO depth
of 8, with a budget on every port between two units (`doc/implementation.rst`).
Every unit is signed off, and `make layout-report` gives the table in `doc/implementation.rst`.

## Known issues

Tests listed in `dv/tests/known_fail.txt` are expected to fail, and
`make test` reports them without failing.

| Item | Reason |
|---|---|
| `top-acq_p150_2step` fails (long list) | The FLL hands over at \|d\| < 2^-N/8, 122 ppm at N = 10, and the phase loop cannot pull in the rest. Offsets within the 20 ppm requirement lock. It was run again on this release and still fails. |
| Alignment time and overshoot at N = 16 | Alignment moves the setpoint by at most `ALIGN_MAX` per epoch, and the unlock rule of the user guide keeps that at 5 ps with the testbench's gains, so a residue near half a cycle takes 256 epochs, 43 ms at N = 16. From +20 ppm both runs aligned about 64.8 ms after the enable. During the ramp the time loop's integrator takes up the ramp rate, and when the ramp ends it carries the phase past the target. The status lines of the -20 ppm runs at N = 16 show the residue passing zero by up to 56 ps (57.7 ps in a rerun of `top-lock_m20_2step_p1_n16_d8` on commit 7ce29ac, aligned 15.8 ms after the enable), and in the measurement window that follows alignment the timestamps and periodic output are off the master by 15 to 21 ps on average, within the targets. A feed-forward of each alignment move a into the FFW of the same update (a x 2^(16-N)), with the holdover average kept free of it and `ALIGN_MAX` raised to 10 ps under a rule of at most an eighth of `UNLOCK_PH_THR`, passed every CI test but is not in this release. At N = 10 it shortened alignment in `top-lock_p20_2step` from 288.6 us to 192.0 us, but each 10 ps move then steps the core clock by about 3.8 ppm for one epoch, the DDMTD tracker lags those steps and their reversal at the end of the ramp, and the TOD was 20.3 ps off the plant 9 us after the aligned status. The RX timestamps peaked at 24.1 ps (3.5 ps rms) against 8.3 ps (2.2 ps rms) without it. Its N = 16 runs were not run to their end, so its gain where the overshoot matters is not measured. |
| Fine RX records after a frequency step | Records without the coarse bit are accurate while the core and RX frequencies are steady. After a step that moves d by 2^-(N+5) or more, the tracker's `fdet` check clears `ph_ok` within about four beat periods, and until then fine records can be off by up to half a cycle, and by a cycle more when the merge takes the wrong counter copy. After a smaller step they can be up to about 470 ps off while the tracker follows it. They are within 200 ps from about 8 beat periods and within 50 ps from about 17 beat periods after the step. These figures come from a model of the tracker (`make ddmtd-model`). On the RTL, `unit-ddmtd_step` checks 13 step cases, not the whole sweep. |
| Ports in the no-beat band | A port whose frequency is within about 2^-N/4 of the helper clock (d near -2^-N) has no beat, so its records are flagged coarse. |
| Reconfiguration tests at the top level | Except for `top-reconfig_ffw_limit`, the `top-reconfig_*` tests keep `FFW_DMAX` at 7.6 ppm per epoch, far above the largest change they see (0.57 ppm), so their per-epoch FFW limit check can hardly fail. The exact match of every phase-locked FFW with the reference model is the binding check. `top-reconfig_ffw_limit` commits 0.179 ppm per epoch, and the FFW is held at that limit in 22 locked epochs, each equal to the reference model. `top-reconfig_tx_lat` changes the plant's TX PHY before the commit, and lock is lost while the time loop takes that up, so lock is watched only from the commit on. |
| Switchover range | An offset difference beyond about 2.1 s between the two references saturates the pending step of a switchover. Firmware steps the TOD for such differences. |
| Not run | `top-linerate_p8_n16_d64` (from +20 ppm at P = 8, N = 16) was stopped at 11 ms of its 90 ms, because an 8-port N = 16 run simulates about 6 us per second (`top-lock_p20_2step_p8_n16_d64` took 3 h 9 min), and `top-linerate_m20_p8_n16_d64` covers the same corner from -20 ppm. |
| Size | The last synthesis gave 453,760 cells for the default build, far above the 40,000-cell guidance for one layout run. In that build `mto_ddmtd` (48,607 cells) and `mto_regs` (40,499) are above it on their own, and each `mto_rxts` has 36,669 to 38,079 cells. At one port the flow's synthesis gave 29,142 cells for `mto_exch` (47,166 before its channels shared one difference pipeline, see `doc/implementation.rst`), 22,303 for `mto_servo` and 13,846 for `mto_ddmtd`. |
| Layout | The units are laid out at one port, not the block. The top-level glue, the wires between units and the top-level clock tree are covered only by the port budgets, and the bounds of the Gray copies and samplers, the sampler skew included, do not include the top-level clock tree. |
| `reconfig_gain` on the netlist | In `make gate` the test fails on the `P1_N10_D16` netlist. The servo never reported `ref_ok`, the port's `fdet` read 0 or ±61 ppm, and the TOD was not acquired within 1.5 ms (`FAIL TOD acquired from reported offsets within 1.5 ms` at 1,503 us). The run simulated about 0.2 us per second and was stopped at 1,505 us, after 2 h. The cause was not found, so it is not known whether it lies in the netlist or in the zero-delay, two-state simulation of the DDMTD samplers, whose flops take a clock as data. No other CI test has run on a netlist, and the bound checkers of `dv/checkers` cannot bind into one. |
| `make synth` with the unit hierarchy | The target keeps the units as hierarchy, prints a table per unit and times the netlist through the unit boundaries. On commit 3baead0 it took 24 min of wall time on a loaded machine, with a peak resident memory of 1.5 GB in Yosys and 1.9 GB in OpenSTA. Its only failing check is still the fast-corner minimum bound of the Gray copies (-29.3 ps), which is left to hold repair. |
| Record conservation proofs | The TX path is proved from frame end to the record FIFO, and the RX path in two parts that meet at the item and result crossings, which `async_fifo` proves on their own in `make formal`. The RX proof leaves the crossings' ready and flush free, so that a write is refused only during a flush is checked only by the simulation assertions `a_sfd_no_overflow` and `a_res_no_overflow`, and the pairing of items and results on the core side only by `unit-rxts`. |
| One-step editor proof | `txts_edit` proves which octets the editor can change, with the allowed octets derived from the parser's outputs, but not the values written into them, which only `make unit-txts` and `make pcap-check` check. It assumes the parser's output contract, which the bound checker asserts in simulation but no proof covers. |
| CI time on two cores | The two-core run of commit ed85f52 took 96 min against the target of about 80 min, with the other six cores busy, so it has about 24 min of margin to the 120-minute landing limit. Its largest parts were the tests (97.8 min of CPU time, of which the three top-level builds take about 38) and the mutants (69 min of CPU time, the register rows the most). Since then `tb_regs` is built without Verilator's logic deduplication, which cut its build from 145 s to 78 s of CPU time and rows M05 and M21 from 120 s to 31 s and 33 s each, and the proof tasks run in parallel. With two jobs `make formal-ci` took 431 s of CPU time and 512 s wall, against 385 s and 643 s one task at a time, both on a loaded machine. The whole two-core run has not been timed again. The five-core run of commit 8d9c859 used 67.4 min of CPU time in its tests, 54.3 in its mutants, 8.1 in its proofs and 2.9 in the crossing check, so two cores need at least about 67 min for it. The top-level builds spend nearly all their time in the C++ compiler, and none of them can serve the tests of another, because `merge_preset_n14` is the only N = 14 case and the `P4_N10_D16` tests need four ports. |
| Deglitch window below the glitch zone | The register accepts any `DGL_WIN` from 1 to 4095, but the window must be longer than the glitch zone of the beat edges (`doc/spec.rst`, DDMTD sampling). With `DGL_WIN` = 1 and 5 ps rms RX jitter, a lane at +26 ppm at N = 10 made the bound checker's `a_no_overwrite` fire in `tb_ddmtd`: the deglitcher accepted more than one edge per beat, and a phase word was overwritten before `mto_sync_word` took it. Nothing refuses such a window, so the `tb_ddmtd` case with a window of 1 runs without jitter. |
| Crossing check | `make cdc` works on word-level cells, so a crossing into one bit of an arithmetic cell is listed for every bit it drives. Data input ports are not tied to a clock, because Yosys does not read the SDC, so only reset inputs count as sources. Whether the bounded delays hold is left to timing. |
| Coverage | The figures are of the RTL of commit 7ce29ac. The reference status fix and the registered switchover of `mto_servo_ref`, the later start of the servo's products, the named widths of `mto_rxts` and the tracker's `fdet` check came later and were not measured, and the full `tb_ddmtd` and `tb_exchm` runs of `make long` have no coverage data. Toggle coverage has no goal and its misses were not judged one by one. |
