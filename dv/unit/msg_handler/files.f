${STG_ROOT}/dv/unit/msg_handler/tb_msg_handler.sv
