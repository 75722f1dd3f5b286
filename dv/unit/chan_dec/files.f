${STG_ROOT}/dv/unit/chan_dec/chan_dec_model_pkg.sv
${STG_ROOT}/dv/unit/chan_dec/tb_chan_dec.sv
${STG_ROOT}/dv/unit/chan_dec/formal/stg_chan_dec_flip_sva.sv
