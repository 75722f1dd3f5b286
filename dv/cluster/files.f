-GMaxNodes=8
-GReceiveNoise=0
-f ${STG_ROOT}/dv/top/files.f
