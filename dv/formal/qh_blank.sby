[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -G Slots=2 --top qh_blank_formal qh_pkg.sv qh_beat_if.sv qh_slotmap_if.sv qh_blank_if.sv qh_blank_csr_if.sv qh_blank_snap.sv qh_blank_detect.sv qh_blank.sv qh_blank_formal.sv
# the proof leaves the detection, the snapshot power and the updated mean
# free, which covers every outcome of the data path and drops its arithmetic
prove: prep -flatten -top qh_blank_formal
prove: cutpoint w:u_blank.u_detect.detect w:u_blank.u_snap.power w:u_blank.u_detect.mean_sum
cover: prep -top qh_blank_formal

[files]
../../rtl/qh_pkg.sv
../../rtl/qh_beat_if.sv
../../rtl/qh_slotmap_if.sv
../../rtl/qh_blank_if.sv
../../rtl/qh_blank_csr_if.sv
../../rtl/qh_blank_snap.sv
../../rtl/qh_blank_detect.sv
../../rtl/qh_blank.sv
qh_blank_formal.sv
