# Keep each unit as its own module through flattening, so the synthesis
# statistics come out per unit. Submodules inside a unit are still flattened.
foreach unit {chn_admission chn_key_extract chn_mask_hash chn_tuple_table chn_overflow
  chn_resolver chn_result chn_update_engine chn_csr} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
