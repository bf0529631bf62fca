Verification
============

The block is verified by simulation under Verilator against one
transaction-level reference, written from the interface specification by
engineers who did not read the RTL bodies. The reference has two parts: a
header-parsing model (``dv/model/chn_ref_parse_pkg.sv``) that gives the key and
the exception class of any 128-byte beat, and a classifier that searches the
committed rule list of a header's generation linearly
(``dv/tb/top/chn_tb_ref_model.svh``). Expected values come only from these
models. Where a model and the RTL disagreed, the specification decided which
one was fixed, and the specification was corrected where it was silent.

Every test runs from random initial state (``+verilator+rand+reset+2``) with
the assertions of the bound checker modules in ``dv/checkers/`` enabled, on
fixed seeds. A test fails on a mismatch, on a failed assertion, or when its
cycle watchdog sees no progress for 100,000 cycles.

Testbenches
-----------

Key extractor (``dv/tb/ext/``)
  Drives the extractor directly with random gaps and checks that every beat
  gives exactly one output 12 cycles later, in order, with the key and class
  of the parsing model. It runs 89 directed frames whose keys were also worked
  out by hand, 20,000 random well-formed frames, 20,000 corrupted frames (bit
  flips, byte overwrites, length and offset corruption, truncation, garbage)
  and a reset with beats in flight.

Update engine (``dv/tb/eng/``)
  Replaces the pipeline around the engine with a behavioural model of the
  table and overflow contents that answers probes 7 cycles after they are
  accepted, with random probe and status backpressure. Every cycle it checks
  that the active generation never changes except at a commit, that no active
  rule is ever missing from the table model during a move, that no key is held
  twice in one generation except the two copies of a move, and that the shadow
  equals the active set after every commit. It runs 14 tests at two sizes.

Top level (``dv/tb/top/``)
  A class-based testbench with a header source with random gaps, a result sink
  with random and long stalls, a control CPU model over AXI4-Lite that reads
  the command FIFO level before every push, the reference classifier and a
  scoreboard that checks every result in order, one per header, against the
  rule list of an epoch whose parity matches the result's generation bit and
  that lies between the commits completed and the commits pushed before the
  header was accepted. A latency monitor measures every header.

Top-level tests
---------------

==================  =====================================================================
Test                What it shows
==================  =====================================================================
six_rule            The six-rule, two-field example of "Data Path Processing in Fast
                    Programmable Routers" (section Packet Classification, Tuple Space
                    Search) in five tables, with IPv6 source and destination prefixes as
                    the two fields, and headers that hit each rule and each overlap
random_lookup       Random descriptors and rules in the tables and the overflow, random
                    headers with about 5% corrupted, gaps and stalls, overflow deletes,
                    re-inserts and spills with commits under traffic
commit_midflight    Commits while headers are back to back, so that the flip lands
                    mid-pipeline
latency             Back-to-back headers with short and long sink stalls. The latency is
                    exactly 27 when the result queue is empty and at most 40 whenever
                    the sink was ready through the header's life
throughput          Source always valid, sink always ready, 100,000 headers
mapped_v4           An IPv6 header from ::ffff:10.1.2.3 misses an IPv4 rule that names
                    the family, and a non-IP frame is classified with family neither
ovf_not_duplicate   A table insert of a key inside a broader overflow rule with another
                    descriptor is OK, not DUPLICATE
irq_status_level    Register reset values and byte strobes, status available as the FIFO
                    level (a clear by software leaves it set while a status waits),
                    FULL and INVALID pending bits
cmd_fifo_full       A push to a full command FIFO is answered SLVERR and changes nothing
==================  =====================================================================

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults drawn across the units by
``scripts/mutants_draw.py``, half in control logic. They are deliberate test
bugs, applied only to copies of the RTL by ``scripts/mutants_run.py``. Each row
names the test expected to catch it. ``make mutants`` runs them all and fails
on a survivor that is not waived in the table.

Known gaps
----------

- An extension chain that ends exactly at byte 128 cannot occur behind
  Ethernet framing, because every header starts at an offset of 2 modulo 4.
  The extractor testbench covers chains that end at bytes 118, 122 and 126,
  and upper-layer headers that start at bytes 126 and 134.
- The latency bound after a sink stall (CREDIT_LIMIT + 1) is checked but was
  never reached. With the sink ready the highest latency seen was 27.
- In commit_midflight most headers have an open epoch range, so two epochs of
  the same parity can both be accepted for one header.
- No test measures the one-cycle admission loss per 256 cycles while updates
  run, and no top-level test reaches a table insert that returns FULL.
