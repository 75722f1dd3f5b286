${STG_ROOT}/dv/unit/chan_enc/tb_chan_enc.sv
