rtl/chn_acl_pkg.sv
rtl/chn_h3_pkg.sv
rtl/chn_reset_sync.sv
rtl/chn_pipe_delay.sv
rtl/chn_fifo.sv
rtl/chn_admission.sv
rtl/chn_ext_pkg.sv
rtl/chn_ext_ip_header.sv
rtl/chn_ext_walk_step.sv
rtl/chn_key_extract.sv
rtl/chn_mask_hash.sv
rtl/chn_ram_1r1w.sv
rtl/chn_write_forward.sv
rtl/chn_tuple_table.sv
rtl/chn_overflow.sv
rtl/chn_resolver.sv
rtl/chn_result.sv
rtl/chn_eng_pkg.sv
rtl/chn_eng_command.sv
rtl/chn_eng_kick_path.sv
rtl/chn_eng_kick.sv
rtl/chn_eng_response.sv
rtl/chn_eng_write_port.sv
rtl/chn_eng_occupancy.sv
rtl/chn_eng_commit.sv
rtl/chn_eng_spill.sv
rtl/chn_update_engine.sv
rtl/chn_csr_counters.sv
rtl/chn_csr.sv
rtl/chn_acl_top.sv
