# Equivalence of mutant M45 and the original chn_ext_walk_step: gold/ holds rtl/chn_acl_pkg.sv,
# rtl/chn_ext_pkg.sv and rtl/chn_ext_walk_step.sv, gate/ the same files with row M45 applied.
# Run with: eqy -f M45.eqy in a folder holding gold/ and gate/.
# Compares the four parameterizations of rtl/chn_key_extract.sv (FIRST_WORD/LAST_WORD/LAST_STEP
# 8/20/0, 15/31/0, 17/31/0, 19/31/1) as modules chn_ext_walk_step1..4 under the wrapper chn_m45_top.
# Assumption: select_needs_q and select_last_byte_q (no reset) power up at zero on both sides
# (setundef -zero -init). The nomatch rules keep these two registers and last_byte in the
# past_window partition, so the proof sees that only last_byte is ever loaded.
# past_window is proved by the sat strategy with temporal induction (base case and induction
# step at length 1, maxsteps 2), so the result holds at every depth, not only up to a bound.
# The five 'Cannot find entity' warnings come from the wrapper chn_m45_top and are expected.
[gold]
read_slang gold/chn_acl_pkg.sv gold/chn_ext_pkg.sv gold/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=8 -G LAST_WORD=20 -G LAST_STEP=0
rename chn_ext_walk_step chn_ext_walk_step1
read_slang gold/chn_acl_pkg.sv gold/chn_ext_pkg.sv gold/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=15 -G LAST_WORD=31 -G LAST_STEP=0
rename chn_ext_walk_step chn_ext_walk_step2
read_slang gold/chn_acl_pkg.sv gold/chn_ext_pkg.sv gold/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=17 -G LAST_WORD=31 -G LAST_STEP=0
rename chn_ext_walk_step chn_ext_walk_step3
read_slang gold/chn_acl_pkg.sv gold/chn_ext_pkg.sv gold/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=19 -G LAST_WORD=31 -G LAST_STEP=1
rename chn_ext_walk_step chn_ext_walk_step4
setattr -mod -unset top *
read_verilog -sv <<EOT
module chn_m45_top (input clk, input [3:0] sv, input [3:0] cv, input [3:0] av, input [4*349-1:0] si, input [415:0] b1, input [527:0] b2, input [463:0] b3, input [399:0] b4, output [4*349-1:0] so);
chn_ext_walk_step1 u_walk_step1 (.clk(clk), .select_valid(sv[0]), .check_valid(cv[0]), .advance_valid(av[0]), .state_in(si[0*349+:349]), .beat_in(b1), .state_out(so[0*349+:349]));
chn_ext_walk_step2 u_walk_step2 (.clk(clk), .select_valid(sv[1]), .check_valid(cv[1]), .advance_valid(av[1]), .state_in(si[1*349+:349]), .beat_in(b2), .state_out(so[1*349+:349]));
chn_ext_walk_step3 u_walk_step3 (.clk(clk), .select_valid(sv[2]), .check_valid(cv[2]), .advance_valid(av[2]), .state_in(si[2*349+:349]), .beat_in(b3), .state_out(so[2*349+:349]));
chn_ext_walk_step4 u_walk_step4 (.clk(clk), .select_valid(sv[3]), .check_valid(cv[3]), .advance_valid(av[3]), .state_in(si[3*349+:349]), .beat_in(b4), .state_out(so[3*349+:349]));
endmodule
EOT
prep -top chn_m45_top
memory_map
opt_clean
setundef -zero -init w:select_needs_q w:select_last_byte_q

[gate]
read_slang gate/chn_acl_pkg.sv gate/chn_ext_pkg.sv gate/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=8 -G LAST_WORD=20 -G LAST_STEP=0
rename chn_ext_walk_step chn_ext_walk_step1
read_slang gate/chn_acl_pkg.sv gate/chn_ext_pkg.sv gate/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=15 -G LAST_WORD=31 -G LAST_STEP=0
rename chn_ext_walk_step chn_ext_walk_step2
read_slang gate/chn_acl_pkg.sv gate/chn_ext_pkg.sv gate/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=17 -G LAST_WORD=31 -G LAST_STEP=0
rename chn_ext_walk_step chn_ext_walk_step3
read_slang gate/chn_acl_pkg.sv gate/chn_ext_pkg.sv gate/chn_ext_walk_step.sv --top chn_ext_walk_step -G FIRST_WORD=19 -G LAST_WORD=31 -G LAST_STEP=1
rename chn_ext_walk_step chn_ext_walk_step4
setattr -mod -unset top *
read_verilog -sv <<EOT
module chn_m45_top (input clk, input [3:0] sv, input [3:0] cv, input [3:0] av, input [4*349-1:0] si, input [415:0] b1, input [527:0] b2, input [463:0] b3, input [399:0] b4, output [4*349-1:0] so);
chn_ext_walk_step1 u_walk_step1 (.clk(clk), .select_valid(sv[0]), .check_valid(cv[0]), .advance_valid(av[0]), .state_in(si[0*349+:349]), .beat_in(b1), .state_out(so[0*349+:349]));
chn_ext_walk_step2 u_walk_step2 (.clk(clk), .select_valid(sv[1]), .check_valid(cv[1]), .advance_valid(av[1]), .state_in(si[1*349+:349]), .beat_in(b2), .state_out(so[1*349+:349]));
chn_ext_walk_step3 u_walk_step3 (.clk(clk), .select_valid(sv[2]), .check_valid(cv[2]), .advance_valid(av[2]), .state_in(si[2*349+:349]), .beat_in(b3), .state_out(so[2*349+:349]));
chn_ext_walk_step4 u_walk_step4 (.clk(clk), .select_valid(sv[3]), .check_valid(cv[3]), .advance_valid(av[3]), .state_in(si[3*349+:349]), .beat_in(b4), .state_out(so[3*349+:349]));
endmodule
EOT
prep -top chn_m45_top
memory_map
opt_clean
setundef -zero -init w:select_needs_q w:select_last_byte_q

[match *]
gold-nomatch select_needs_q
gold-nomatch select_last_byte_q
gold-nomatch last_byte
gold-nomatch short_last_byte
gold-nomatch long_last_byte

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
