yosys -import

foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib] {
  read_liberty -lib $lib
}
read_slang -D QH_ASAP7 -D SYNTHESIS --ignore-assertions --top qh_top -f rtl/qh_top.f
hierarchy -check -top qh_top
yosys proc
flatten
opt_clean
memory_collect
write_json $::env(WORK)/storage/qh_top.json
