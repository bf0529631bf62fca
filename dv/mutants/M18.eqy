# Equivalence of mutant M18 and the original chn_csr: gold/ holds rtl/chn_acl_pkg.sv,
# rtl/chn_fifo.sv, rtl/chn_csr_counters.sv and rtl/chn_csr.sv, gate/ the same files with row M18 applied.
# Run with: eqy -f M18.eqy in a folder holding gold/ and gate/.
[gold]
read_slang gold/chn_acl_pkg.sv gold/chn_fifo.sv gold/chn_csr_counters.sv gold/chn_csr.sv --top chn_csr
prep -top chn_csr
memory_map
opt_clean

[gate]
read_slang gate/chn_acl_pkg.sv gate/chn_fifo.sv gate/chn_csr_counters.sv gate/chn_csr.sv --top chn_csr
prep -top chn_csr
memory_map
opt_clean

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
