# Chenango-ACL

Chenango-ACL is a five-tuple IPv4/IPv6 access-control classifier for the
ingress pipeline of a switch chip. It takes one packet header per clock, looks
it up by tuple space search in NUM_TABLES two-way cuckoo hash tables and a
ternary overflow array, and returns one 64-bit result per header, in header
order, at a fixed latency. Rules are inserted, deleted and committed over
AXI4-Lite while traffic runs. The RTL is SystemVerilog, written for 600 MHz
on ASAP7.

```
 header AXI4-Stream          +-----------+  key  +----------+ rows +------------+ hits +----------+  +--------+
 (1024 b + tuser) --admit--->| key       |------>| mask and |----->| tuple      |----->| priority |->| result |--> result
                             | extractor |   +-->| hash     |      | tables     |      | resolver |  | queue  |   AXI4-Stream
                             +-----------+   |   +----------+      +------------+      +----------+  +--------+
                                             |        |                  ^ writes          ^             | credits
                                        probe|        v                  |                 |             v
                                             |   +----------+            |                 |         admission
                                             |   | overflow |------------|-----------------+
                                             |   | array    |<--writes-+ |
                                             |   +----------+          | |
                                        +----+-------------------------+-+--+  commands  +-----------------+
                                        | update engine (probe, kick, commit)|<-----------| command and     |<--> AXI4-Lite
                                        +------------------------------------+-statuses-->| status unit     |--> irq
                                                                                          +-----------------+
```

## Features

- 308-bit key: source and destination address, L4 ports or ICMP type and
  code, protocol, address family and a 10-bit ingress port.
- Parser for Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with
  up to three extension headers, TCP, UDP, ICMP and ICMPv6, with seven
  exception classes and a programmable action per class.
- NUM_TABLES tuple tables (4 to 16, default 16) of 2 x ROWS_PER_WAY rows with
  4-slot buckets (32 to 256 rows, default 128), in 1R1W RAM behind a wrapper
  that maps onto ASAP7 fakeregfile macros.
- OVERFLOW_ENTRIES ternary overflow entries (16 to 64, default 64).
- Highest priority wins, then the lower rule index, then the lower table, and
  the overflow array loses a full tie.
- Two rule generations. Inserts and deletes change the shadow generation and
  a commit switches generations between two headers.
- Cuckoo inserts with a random-walk kick-path search of up to KICK_BOUND
  moves, spill to the overflow array after a failed search.
- Fixed pipeline of 28 cycles and a credit limit of 29, so a sink stall only
  drains the pipeline.
- Write forwarding from one registered copy of the engine's write command
  and a row match in each table, so a lookup that reads a row in the cycle
  the engine writes it sees the new row.
- Registers over AXI4-Lite with 48-bit packet, miss, exception-class,
  match and spill counters, occupancy words and an interrupt, described for
  software by the C header [include/chn_acl_regs.h](include/chn_acl_regs.h).

The specification is in [doc/interface.rst](doc/interface.rst) and the
architecture notes in [doc/architecture.rst](doc/architecture.rst). The update
protocol's model check is described in
[doc/update_protocol.rst](doc/update_protocol.rst), and the review findings
are kept in [doc/design_review.rst](doc/design_review.rst).

## Running

The tools are Verilator 5, slang, Yosys with read_slang, sby, Verible,
Python 3, tshark, ccache, rumur and Scapy (the last four installed by
`.ci/run`), and the OpenROAD flow with its ASAP7 platform for `make synth`,
`make pnr` and `make gates`.

```
make lint      # Verilator -Wall, slang and the Verible format check on the default build
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # register header, parsing model, captures, unit and top-level tests
make formal    # the sby proofs of formal/
make test-long # full-length runs of the target figures and the further sizes and seeds (outside CI)
make coverage-check  # line, branch and cover-point coverage of the make test runs, against the exclusions
make coverage  # adds toggle coverage of the top's ports and interconnect (outside CI)
make mutants   # the one-line faults of dv/mutants/mutants.tsv, each on a copy of the RTL
make checker-faults  # a planted fault per checker assertion, each must trip exactly its assertions (outside CI)
make synth     # full default build through the OpenROAD flow's synthesis, timed and judged at WC (outside CI)
make model     # rumur models of the update protocol at the package's stage numbers
make pnr      # every unit through the OpenROAD flow at WC and BC with its sign-off verdict, then make gates (outside CI)
make pnr UNIT=<module>  # one unit alone
make gates     # 14 top-level runs on the netlist at 4/32/16 and its reset from X (outside CI)
make gates-faults  # two deliberate result-bit faults on copies of that netlist, each must fail (outside CI)
```

The test command, which CI runs through `.ci/run`, is
`make lint elab test coverage-check formal mutants model`, with `make -j` for
`test` and `formal` so that the top-level tests and the proofs run side by
side. The simulations of `make test` are built with line, branch and
cover-point coverage, and `make coverage-check` merges the data of exactly
those runs. `.ci/run` prints the CPU and wall time of every stage and of
the whole run at the end. Its last clean-clone run with an empty HOME, on the
released RTL and testbench, passed in 61.4 CPU-minutes and 14.8 minutes on 8
cores beside a gate-level build: 0.8 for lint and elab, 44.0 for test, 3.2
for formal, 10.4 for the mutant campaign and 2.6 for the models. An earlier
run took 36.6 CPU-minutes and 8.7 minutes on 8 cores, and 37.1 CPU-minutes
and 20.2 minutes on two cores beside other work.

The tests are the register header check (`make test-regs`), the parsing
model's check against keys worked out by hand (`make test-model`), the
capture cross-check against tshark (`make test-pcap`), the extractor
testbench (`dv/tb/ext`, seeds 1 to 3), the update engine testbench
(`dv/tb/eng`, 18 tests at 4/32/16 and 16/128/64, seeds 1 to 3) and the
top-level testbench (`dv/tb/top`). Sizes are given as tables/rows per
way/overflow entries. `make test` has 50 top-level runs, at the default
size (16/128/64) and at 4/32/16, 4/256/64 and 16/256/64 across the parameter
range. `make test-long` has 29 more, at the default size, at 16/256/64 and
at four further sizes (16/32/64, 16/32/16, 8/128/64 and 5/32/17, the last
with a table count and an overflow size that are not powers of two). The test plan is in
[doc/verification.rst](doc/verification.rst).

## Measured results

This is release 1.0, and its ID register reads 0x43484E10 (version 1.0).
It does not yet pass `make pnr`, the layout sign-off of the requirements:
eleven of the twelve units pass, and the tuple table does not (known
issues). Figures are cycle
counts at the default size unless a size is given, each from the make
target in its row, on the released RTL unless the row says otherwise.

| Target of the requirements | Result | Make target |
|---|---|---|
| 595 Mpps: 595/600 headers per cycle at 600 MHz, back to back | 100,000 headers in 100,000 cycles (throughput) | make test |
| 595/600 headers per cycle while one insert per 6,000 cycles runs against tables at 85% load | 0.9985 and 0.9983 headers per cycle on seeds 1 and 2, each insert with a delete in its table and a commit every ten inserts; 100 of 100 offered inserts completed on each, mean insert time 1,388 and 2,015 cycles, longest 9,878 and 15,878, command FIFO peak 3 and 6 of 8, no backlog growth (insert_rate_target) | make test-long |
| Fixed latency of at most 40 cycles for every header, malformed or not | 28 cycles for every header that met an empty result queue, malformed or not (every top-level test); 28 cycles for every header accepted with the sink ready, also when the sink was released at the edge of its acceptance with 28 results ahead (sink_stall_bound) | make test |
| At least 90% fill of every tuple table on random keys before its first insert failure, kick bound 128 | lowest table 91% at 32 rows, 94% at 128 rows and 94% at 256 rows (fill_target) | make test-long |
| Random-mutation campaign of at least 200,000 headers, no hang, exception counts printed | one run of 200,000 headers in 264,526 cycles and three of 50,000 in 73,874 to 78,179 cycles, every result checked, the class counts of the parsing model and of the results equal and printed (mutation_campaign) | make test-long |
| A resident rule is never missed while it is moved | 231,655 and 389,212 lookups of a rule that kick paths moved 3 and 2 times, all hits, 228 and 290 lookup reads at the edge a write of the same row is made, and a cuckoo copy read in the cycle it lands on each seed (elephant_kicks at 4 tables and 32 rows, two seeds) | make test |
| Every result the best match of exactly the old or exactly the new generation, one result per header in header order | every result of every top-level run checked in order against the rule list of one epoch (scoreboard; commit_midflight, commit_exact), and the formal proofs of the test plan | make test, make formal |
| 16,384 rules in 16 tables of 2 x 128 rows of 4-slot buckets, and 64 overflow entries | the default build holds 16,384 table slots and 64 overflow entries; fill_target fills every table to its first failed insert (94% of its slots at 128 rows), so no run holds 16,384 rules | make test-long |
| Parameter range: 4 to 16 tables, 32 to 256 rows, 16 to 64 overflow entries | 50 top-level runs at 16/128/64, 4/32/16, 4/256/64 and 16/256/64, and 29 more at 16/128/64, 16/256/64, 16/32/64, 16/32/16, 8/128/64 and 5/32/17 | make test, make test-long |
| Survives any garbage in a header | the extractor testbench's 20,000 corrupted frames on three seeds, the captures, and the mutation campaign above, with every key and class against the parsing model | make test, make test-long |
| Registers, interrupt and C header as specified | every register, counter and the interrupt against the reference model (csr_readback, counters, irq_status_level, irq_pending, cmd_fifo_full, register_meet); 170 constants of the C header equal to the RTL package | make test |
| Lint and elaboration clean | Verilator -Wall and slang on the default build with every waiver commented; Yosys finds no latch, combinational loop, undriven or multiply driven net | make lint, make elab |
| Coverage: 90% of lines and branches, every exclusion with a reason, every cover point of the test plan | 326 of 328 line and 434 of 434 branch points hit, the other two lines running only at elaboration; all 22 cover points of the test plan hit, fewest 3 (make coverage-check, in CI); 36,982 of 37,206 toggle points hit and the other 224 excluded by name with their reasons (make coverage) | make coverage-check, make coverage |
| Formal proofs of the invariants | 9 proofs (the resolver at 4 and at 16 tables), every property unbounded by k-induction | make formal |
| At least 30 one-line RTL faults, each killed or proved equivalent, at most two waived | 95 rows: 84 killed; M18, M35, M42, M45, M68, M69, M85, M86, M87 and M94 proved equivalent by eqy or by an sby miter from reset, all ten on the current RTL (make mutant-proofs, 39 CPU-minutes); M53 waived with its reason in the table, one of the two allowed | make mutants, make mutant-proofs |
| Update protocol models pass | both models pass, drain margin 5 cycles over the overflow check | make model |
| 600 MHz at the slow corner, before placement | met, worst slack +471.6 ps (below) | make synth |
| 600 MHz in layout, setup met at WC and hold at BC, no routing DRC, for every unit | passes for the reset synchronizer, admission, the key extractor, mask and hash at 4 tables, the forward unit, the meta delay line, the overflow array at 16 entries, the resolver, the result queue, the update engine at 4 tables and 16 overflow entries and the command and status unit; fails for the tuple table (known issues) | make pnr |
| Netlist passes top-level tests and leaves reset from X | 14 top-level runs on the netlist at 4/32/16 against the reference model, and the release from reset from X in Icarus with 48 results checked; both deliberate result-bit faults on copies of the netlist caught | make gates, make gates-faults |
| CI within its budget of 100 CPU-minutes, aimed at half an hour | passed in 61.4 CPU-minutes and 14.8 minutes on 8 cores beside a gate-level build, from a clean clone with an empty HOME (each stage above); 36.6 CPU-minutes and 8.7 minutes in an earlier run, 37.1 and 20.2 on two cores | .ci/run |

### Synthesis (make synth)

The default build (16 tables, 128 rows, 64 overflow entries) synthesized by
the OpenROAD flow's Yosys step for ASAP7 with the 704 fakeregfile_128x64
macros as library cells, and timed by OpenSTA at the slow corner (WC)
against `syn/chn_acl.sdc` at 1,667 ps, after `repair_design -pre_placement`
has buffered the high-fanout nets. Data pins only: recovery and removal
checks are excluded before the reset tree is buffered. The target fails
when the clock period is not 1,667 ps or the WNS or TNS is negative.

| Unit | Cells | Flops | Macros | Area (um2) |
|---|---|---|---|---|
| admission | 3,460 | 1,066 | 0 | 672 |
| key extractor | 41,583 | 11,600 | 0 | 6,900 |
| mask and hash | 74,778 | 8,263 | 0 | 10,642 |
| tuple tables (16) | 295,997 | 24,992 | 704 | 229,662 |
| overflow | 218,229 | 45,100 | 0 | 33,179 |
| resolver | 5,449 | 681 | 0 | 731 |
| result | 6,662 | 1,277 | 0 | 941 |
| update engine | 45,178 | 5,743 | 0 | 5,741 |
| command and status | 34,898 | 6,346 | 0 | 4,945 |
| top level (reset, forward unit, meta delay) | 3,053 | 952 | 0 | 543 |
| total | 729,287 | 106,020 | 704 | 293,955 |

These figures are from the current RTL, on which `make synth` passes.
Worst setup slack +471.6 ps (no negative slack), from the overflow's s18 entry-hit register into the first
level of its best-hit tree. The run took 67.5 CPU-minutes at a peak of
8.5 GB. A tuple table holds 1,562 flops: its write register, the write
enables per macro column, the row-match flags per macro column, a masked key
register per way, the forward flags of s20, and the s21 result and readback
registers. The engine's 5,743 flops include the expanded overflow mask and
the one-hot entry load that its write port registers. Before the re-staging the same flow gave 848,941 cells and
151,211 flops, and a worst slack of +380.8 ps after buffering (−12,199 ps
without it, all on the RAM wrapper's forwarding registers).

### Unit layouts (make pnr)

The block is far past 40,000 cells at every size, so `make pnr` lays it out
unit by unit. Each unit of the top goes through the stock OpenROAD flow for
ASAP7 from `syn/pnr.mk` and `syn/chn_acl.sdc`, timed at WC and BC, and
`scripts/pnr_report.py` reads the flow's reports into one table per unit.
Mask and hash, the overflow array and the update engine, each past 40,000
cells at the default size, are laid out at 4 tables and 16 overflow
entries, the meta delay line at the top's 6 bits and 2 stages, and the
other units at the default size. `syn/pnr.mk` gives each unit's size and
floorplan, so `make pnr UNIT=<module>` lays out one unit exactly as the full
run does. The full run then runs `make gates` and prints one verdict line per
unit. A unit fails unless the clock period is 1,667 ps, the setup and hold
worst slack and TNS are not negative, detailed routing leaves no DRC
violation, OpenROAD's `design_is_routed` finds every net of the final
database routed (`syn/chn_routed.tcl`), and every flow stage has finished.
A unit whose flow stops still gets a report, so one failure does not hide
the others. Slack and TNS are the worst over both corners, as the flow
reports them. Once the clock is propagated, the port budgets count from the
clock's arrival at a register of the unit, since the neighbouring units sit
on the same balanced tree. A tuple table's lookup and write inputs get
600 ps instead of 500 ps for their broadcast across the block.

Detailed routing holds most of the memory. It grows with the die area, from
about 3 GB for a 40 um die to 11 GB for a 100 um die, so the update engine
is laid out at 38% utilization, where its 3,709 ports fill 88% of the pin
slots.

| Unit | Size and floorplan | Setup WNS (ps) | Hold WNS (ps) | DRC | Cells | Peak memory | make pnr |
|---|---|---|---|---|---|---|---|
| chn_reset_sync | die 10.8 um | +1,030.4 | +33.8 | 0 | 76 | under 1 GB | passes |
| chn_admission | default, 20% utilization for its 2,110 pins | +392.8 | +39.1 | 0 | 6,161 | 3.6 GB | passes |
| chn_key_extract | default, 40% utilization, density 0.55 | +516.3 | +29.8 | 0 | 43,784 | 15.6 GB | passes |
| chn_mask_hash | 4 tables | +112.1 | +30.8 | 0 | 26,124 | 8.0 GB | passes |
| chn_write_forward | default | +504.7 | +19.3 | 0 | 4,173 | 2.6 GB | passes |
| chn_tuple_table | default, 44 macros in a fixed grid | — | — | — | 46,075 | — | fails (known issues) |
| chn_pipe_delay | the top's meta delay line (6 bits, 2 stages) | +1,027.7 | +34.1 | 0 | 76 | 1.0 GB | passes |
| chn_overflow | 16 entries | +178.9 | +30.9 | 0 | 57,556 | 19.0 GB | passes |
| chn_resolver | default | +294.6 | +25.6 | 0 | 5,958 | 3.0 GB | passes |
| chn_result | default | +342.2 | +47.0 | 0 | 6,700 | 3.3 GB | passes |
| chn_update_engine | 4 tables, 16 overflow entries, 38% utilization | +332.7 | +29.1 | 0 | 30,670 | 11.1 GB | passes |
| chn_csr | default | +333.4 | +33.9 | 0 | 39,299 | 11.5 GB | passes |

Every row that passes is from the current RTL and settings, judged by the
current report, in runs of `make pnr UNIT=<module>` or of the same flow
calls split before detailed routing. Peak memory is the largest resident
size of the flow's processes. `make pnr` runs its units one after another,
so it needs the memory of its largest unit; of the units that finish, that
is the overflow array. The whole `make pnr` has not been run in one go, and
`make gates` has not been run since the release it is listed for in the
results table.

## Known issues

- `make pnr` fails for the tuple table. It misses hold at BC by 8.3 ps
  after global routing, and its detailed routing has not finished (make pnr
  UNIT=chn_tuple_table, run through global routing on the released RTL,
  which is the current table RTL). With four macro clock pins to a clock
  leaf buffer, the macro clocks arrived up to 450 ps after the register
  clocks, and setup missed by 253.5 ps from the row input
  ``hash_tbl_row_s19``, behind nine hold buffers. With one leaf buffer per
  macro (design review row 29), setup is met (+8.1 ps, TNS 0) and hold
  misses by up to 8.3 ps at nine endpoints, the worst at macro write inputs
  (TNS -18.3 ps). After clock-tree synthesis the macro clocks arrive about
  340 ps after the register clocks (585 ps against 245 ps at WC), so every
  macro read loses that much to the s20 compare and every macro write
  input needs that much hold delay. Its first detailed-routing pass grew to
  19.0 GB at 80 % in a 248 um die and was stopped there.
- `make gates-faults` holds the top priority bit and the top rule-index
  bit at zero, each in its own copy of the netlist. Both copies failed
  random_lookup (both seeds), commit_midflight and latency, and passed the
  other ten runs, since only those four runs use priorities from 32,768 and
  rule indices from 8,192. On the 4-table netlist the random tests decide
  no hit by the table number, by a table against the overflow array or by
  the overflow entry number; only full_tie_order reaches those ties there.
- `make test-long` is outside CI because of its CPU time: its last run, on
  the released RTL and testbench, passed all 29 runs in 51.1 CPU-minutes
  with its builds.
- make coverage runs the simulations of `make test` with line, branch and
  cover-point data and adds the toggle bench (34 CPU-minutes in its last
  run). The toggle bench starts every
  variable at zero and clears its counters at the first release of reset,
  so the toggle exclusions name only bits that the specification keeps
  constant at the default size. The engine's kick-bound clamp is reached
  only in the engine testbench, because the KICK_BOUND register already
  stores 128 for larger writes, and the FIFO cover point "full, pop and push
  in one cycle" is excluded because every FIFO refuses a push while full.
- toggle_sweep aims keys at chosen rows by solving the H3 matrices of the
  RTL package. The matrices choose only the stimulus, and every status,
  result and register read is checked against the reference model.
- That every update command ends with a status is proved as a falling rank
  of engine steps and bounded loops, not as liveness. The forward proof
  tracks one slot, so the merge of several hitting slots is checked only in
  simulation.
- `make synth` times the netlist before placement, after `repair_design
  -pre_placement` has buffered the high-fanout nets, with no wire estimate
  and ideal clocks. The run takes about 68 CPU-minutes, so it is outside CI.
- The port delays (500 ps max, 50 and 20 ps min, 600 ps for a table's
  broadcast inputs) are the project's own budget, since no requirement
  gives one.
- The extractor's three added stages cost about 3,400 flops. A quick unit
  synthesis without buffering showed the earlier first stage and walk steps
  already within 1,667 ps, so the extra stages were taken because a reading
  of the RTL put those paths at the budget.
- Each table keeps a 340-bit readback register at s21, loaded only by
  probes, because dropping it needs a table number in the probe.
- A long kick path under full traffic takes up to about 16,000 cycles for
  one insert (15,878 in insert_rate_target on seed 2), because the engine gets one probe slot in 256 cycles.
- The latency bound after a sink stall (CREDIT_LIMIT + 1 = 30 cycles) is
  checked but cannot be reached by a result queue that hands on a waiting
  result in the cycle after the one ahead of it leaves, as this one does. A
  header accepted with the sink ready has at most 28 results ahead, so its
  result is valid after 28 cycles. The interface specification does not
  require the queue to be that fast, so the tests require 30, not 28.
- The interface specification puts the flip of a commit after its push and
  before its status, with no cycle count, so commit_exact takes each flip
  from the results' generation bits and checks it against that window and
  the STATE reads. A design that flipped later than needed, but before the
  status, would pass. With the engine idle the first header of the new
  generation was accepted 4 cycles after the handshake. register_meet takes
  the cycle of a status push from the engine's status handshake inside the
  top, since no port shows it, and a KICK_BOUND write in the cycles in which
  the engine takes an insert, or during its kick search, is not driven;
  doc/verification.rst lists these under Known gaps.
- A commit makes one sync probe per dirty row and each waits for the probe
  slot of 256 cycles, so under full traffic a commit with every row dirty
  takes about ROWS_PER_WAY x 256 cycles (about 33,000 at 128 rows), during
  which the command FIFO is not drained. The interface specification does
  not state this figure.
- Two wide crossings were found by reading the RTL and have not been laid
  out together: the 16 table responses (about 6,000 nets) meet at a 16:1 mux
  in the engine's response register, and the overflow valid bits cross to
  the engine's set-tuple decision through a 64-way OR per table. Unit
  layouts give these inputs a 500 ps budget but cannot show the wires
  between the units. The s17 key of mask and hash no longer drives the
  overflow compares (design review row 27), and the engine reduces the
  overflow match and free vectors before its response register. The
  overflow array has been laid out only on its own, at 16 entries.
- 213 of the 215 checker assertions have been shown failing, each on its
  own planted fault (make checker-faults, 195 rows, all caught in its last
  full run, 8.6 CPU-minutes). The other two follow from others and have no
  row (doc/verification.rst, Checker faults). Which assertions a fault
  trips first depends on the order of events on seed 1, so a change to a
  testbench can leave a row failing until it is corrected. The FIFO
  checkers are bound in the parents of the three FIFOs, so a new FIFO
  instance gets no checker until it is bound.
- No header that random_lookup looks up on seed 1 at the default size
  misses every table and the overflow array, so that test checks no plain
  miss. update_corners sends misses on purpose.
- The extractor testbench opens the captures of dv/tests/cases by a path
  relative to the repository's root. Started from another folder, it
  fails because it cannot load them, so it must be run from the root, as
  `make test-ext` does.
- The requirements name eqy or mcy for the equivalence proofs of
  surviving mutants. Five rows (M35, M42, M86, M87 and M94) differ from the
  original only in a reset value that is always loaded before it is read,
  which needs a proof from reset, so they are proved by sby miters by
  k-induction instead, each shown able to fail on an observable copy
  (doc/verification.rst, Mutants).
- No run holds 16,384 rules: fill_target fills each table to its first
  failed insert, which comes at 91% to 94% of its slots.
- An extension chain cannot end exactly at byte 128 behind Ethernet framing,
  because every header starts at an offset of 2 modulo 4. The tests cover
  chains whose last needed byte is 119, 123 and 127.
- Counts are deposited only into counters that exist at every size, so a
  spill counter is carried across 2^32 only in a 4-table build.
