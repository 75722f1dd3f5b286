[tasks]
prove

[options]
mode bmc
depth 41

[engines]
abc bmc3

[script]
read_slang -D STG_NO_ASSERT -D FORMAL -I . stg_pkg.sv stg_msg_pkg.sv stg_ram_1p.sv stg_ram_2p.sv stg_msg_prio_enc.sv stg_msg_table.sv msg_codec_clean.sv stg_msg_ecc.sv stg_msg_arbiter.sv stg_msg_locks.sv stg_msg_fetch.sv stg_msg_match.sv stg_msg_host.sv stg_msg_xfer.sv stg_msg_fifo.sv stg_msg_commit.sv stg_msg_handler.sv stg_msg_handoff_check.sv msg_handoff_check.sv --top msg_handoff_check
prep -top msg_handoff_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_pkg.sv
../../../rtl/stg_msg_pkg.sv
../../../rtl/lib/stg_ram_1p.sv
../../../rtl/lib/stg_ram_2p.sv
../../../rtl/stg_msg_prio_enc.sv
../../../rtl/stg_msg_table.sv
msg_codec_clean.sv
../../../rtl/stg_msg_ecc.sv
../../../rtl/stg_msg_arbiter.sv
../../../rtl/stg_msg_locks.sv
../../../rtl/stg_msg_fetch.sv
../../../rtl/stg_msg_match.sv
../../../rtl/stg_msg_host.sv
../../../rtl/stg_msg_xfer.sv
../../../rtl/stg_msg_fifo.sv
../../../rtl/stg_msg_commit.sv
../../../rtl/stg_msg_handler.sv
stg_msg_handoff_check.sv
msg_handoff_check.sv
