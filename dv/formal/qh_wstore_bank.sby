[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top qh_wstore_bank_formal qh_pkg.sv qh_wstore_bank.sv qh_commit_model_checker.sv qh_wstore_bank_formal.sv
prep -top qh_wstore_bank_formal

[files]
../../rtl/qh_pkg.sv
../../rtl/qh_wstore_bank.sv
../../rtl/qh_commit_model_checker.sv
qh_wstore_bank_formal.sv
