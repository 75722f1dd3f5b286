${STG_ROOT}/dv/unit/chan_dec/chan_dec_model_pkg.sv
${STG_ROOT}/dv/unit/chan_dec/tb_chan_dec.sv
