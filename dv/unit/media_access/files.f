+incdir+${STG_ROOT}/dv/unit/media_access
${STG_ROOT}/dv/unit/media_access/tb_media_access.sv
