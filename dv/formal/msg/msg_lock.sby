[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D STG_NO_ASSERT -I . stg_pkg.sv stg_msg_pkg.sv stg_msg_locks.sv msg_lock_check.sv --top msg_lock_check
prep -top msg_lock_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_pkg.sv
../../../rtl/stg_msg_pkg.sv
../../../rtl/stg_msg_locks.sv
msg_lock_check.sv
