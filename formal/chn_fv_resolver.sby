[tasks]
tables_4
tables_16

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
tables_4: read_slang -D FORMAL chn_acl_pkg.sv chn_resolver.sv chn_fv_resolver.sv --top chn_fv_resolver
tables_16: read_slang -D FORMAL -G NUM_TABLES=16 chn_acl_pkg.sv chn_resolver.sv chn_fv_resolver.sv --top chn_fv_resolver
prep -top chn_fv_resolver
# the table hits are 31 bits each, so the port width shows the size that was elaborated
tables_4: select -assert-count 1 w:tbl_rsv_hit_s21 s:124 %i
tables_16: select -assert-count 1 w:tbl_rsv_hit_s21 s:496 %i

[files]
../rtl/chn_acl_pkg.sv
../rtl/chn_resolver.sv
chn_fv_resolver.sv
