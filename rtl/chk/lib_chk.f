kn_hs_chk.sv
kn_fifo_chk.sv
kn_skid_chk.sv
kn_rr_arb_chk.sv
kn_ram_chk.sv
kn_ready_lists_chk.sv
kn_lib_bind.sv
kn_lib_props.sv
kn_lib_props_bind.sv
