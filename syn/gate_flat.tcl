yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set top $::env(GATE_MODULE)

# combinational cells become their liberty functions
foreach group {AO_RVT_TT_nldm_211120 INVBUF_RVT_TT_nldm_220122 OA_RVT_TT_nldm_211120 SIMPLE_RVT_TT_nldm_211120} {
  read_liberty $lib_dir/asap7sc7p5t_$group.lib.gz
}

# flops and macros stay cells with simulation models
read_liberty -lib $lib_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
foreach macro {fakeram7_256x256 fakeram_256x128 fakeram7_128x64 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46} {
  read_liberty -lib $lib_dir/$macro.lib
}

read_verilog $::env(GATE_PART)
hierarchy -top $top
setattr -unset src -unset hdlname
setattr -mod -unset src -unset keep_hierarchy
flatten -noscopeinfo
opt_clean -purge

# only gates, flops, macros and the units of qh_top may be left
select -assert-none t:* t:\$_* %d t:DFFHQx4_ASAP7_75t_R %d t:fake* %d t:qh_* %d
stat
write_verilog -noattr $::env(GATE_FLAT)
