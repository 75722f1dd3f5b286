[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 6

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D STG_NO_ASSERT -I . stg_pkg.sv stg_guardian_pkg.sv stg_guardian_window.sv guardian_window_check.sv --top guardian_window_check
prep -top guardian_window_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_pkg.sv
../../../rtl/stg_guardian_pkg.sv
../../../rtl/stg_guardian_window.sv
guardian_window_check.sv
