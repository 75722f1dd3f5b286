+incdir+${STG_ROOT}/dv/unit/frame_proc
${STG_ROOT}/dv/unit/frame_proc/tb_frame_proc.sv
