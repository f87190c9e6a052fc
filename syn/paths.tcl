# label, unit module, start instance pattern, end instance pattern
set named_paths {
  "link compare-and-update loop"
  mpf_link
  {^(u_link\.)?g_bank\[[0-9]\]\.u_bank\.wb_entry_reg}
  {^(u_link\.)?g_bank\[[0-9]\]\.u_bank\.wb_entry_reg}
  "dep lane bypass"
  mpf_dep
  {^(u_dep\.)?(lane_[a-z0-9_]+_reg|read_select_reg|write_select_reg|dt_chain[01]_reg)}
  {^(u_dep\.)?dt_chain[01]_reg}
}
