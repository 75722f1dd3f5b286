${STG_ROOT}/dv/unit/msg_codec/tb_msg_codec.sv
