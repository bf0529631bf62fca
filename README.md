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
- Fixed pipeline of 27 cycles and a credit limit of 28, so a sink stall only
  drains the pipeline.

The specification is in [doc/interface.rst](doc/interface.rst). The update
protocol's model check is described in
[doc/update_protocol.rst](doc/update_protocol.rst), and the review findings
are kept in [doc/design_review.rst](doc/design_review.rst).

## Running

The tools are Verilator 5, slang, Yosys with read_slang, Verible, Python 3
and, for the protocol models, rumur.

```
make lint      # Verilator -Wall, slang and the Verible format check on the default build
make elab      # Yosys: no latch, combinational loop, undriven or multiply driven net
make test      # self-checking unit and top-level tests, fixed seeds, assertions on
make mutants   # the one-line faults of dv/mutants/mutants.tsv, each on a copy of the RTL
make model     # rumur models of the update protocol (outside CI)
```

The test command, which CI runs through `.ci/run`, is
`make lint elab test mutants`.

The tests are the extractor testbench (`dv/tb/ext`), the update engine
testbench (`dv/tb/eng`) and the top-level testbench (`dv/tb/top`). The test
plan is in [doc/verification.rst](doc/verification.rst).

## Measured results

Figures are cycle counts from `make test` at the default size unless a size
is given.

| Target | Result |
|---|---|
| 595/600 headers per cycle | 100,000 headers in 100,000 cycles (throughput) |
| 595/600 headers per cycle with one insert per 6,000 cycles at 85% load | 0.9985 headers per cycle, 100 of 100 inserts completed, 4.77 probes per insert (insert_rate_target) |
| Fixed latency of at most 40 cycles | 27 cycles for every header that met an empty result queue (every top-level test) |
| 90% fill per table before the first insert failure, 128-kick bound | lowest table 94.3% at 128 rows, 92.5% at 32 rows, 93.9% at 256 rows (fill_target) |
| Mutants | 28 of 30 killed; M18 proved equivalent by eqy and M35 waived with its reason in the table (make mutants) |

Synthesis and layout have not been run, so the 600 MHz clock is a design
intent that no timing report backs yet.

## Known issues

- Not built yet: the packet, miss, exception-class and per-table counters,
  the C register header, the Scapy captures with the tshark cross-check, the
  200,000-header mutation campaign through the top level, reset tests in
  mid-traffic, the parameter range in make test, coverage, formal proofs,
  `make synth` and `make pnr`.
- Timing at 600 MHz is unproven because no synthesis has been run.
- The insert-rate run measures 0.99 inserts per 6,000 cycles, because the
  last insert, delete and commit finish 5,145 cycles after its 600,000-cycle
  window. Every offered insert completed. One insert with a long kick path
  took 8,425 cycles under full traffic, since the engine gets one probe slot
  in 256 cycles.
- The latency bound after a sink stall (29 cycles) is checked but was never
  approached. With the sink ready no header took more than 27 cycles.
- An extension chain cannot end exactly at byte 128 behind Ethernet framing,
  because every header starts at an offset of 2 modulo 4. The tests cover
  chains that end at bytes 118, 122 and 126.
- The RAM wrapper registers the write data and mask of every way for its
  same-row forwarding, about 2,700 flops a way and 87,000 at the default size.
- The update engine's main file has about 680 lines of logic, above the
  600-line guideline.
- A reading of the RTL (no synthesis) puts these paths at or above the
  1,667 ps budget: the extractor's first stage (tag, EtherType, L3 offset
  and a 17-bit length subtraction in one cycle), the offset and datagram-end
  arithmetic of each extension-walk step, the engine's 256-bit dirty-row
  search feeding the probe register, and the engine's write bus, which one
  register drives to every macro of every table.
- The RAM wrapper's read-bank and forwarding select flops are loaded with
  each read and have no reset. Nothing reads them before their first load.
