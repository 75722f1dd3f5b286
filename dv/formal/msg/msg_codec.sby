[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D STG_NO_ASSERT -I . stg_pkg.sv stg_msg_pkg.sv stg_msg_codec.sv msg_codec_check.sv --top msg_codec_check
prep -top msg_codec_check

[files]
../../../rtl/stg_assert.svh
../../../rtl/stg_pkg.sv
../../../rtl/stg_msg_pkg.sv
../../../rtl/stg_msg_codec.sv
msg_codec_check.sv
