+incdir+${STG_ROOT}/rtl
${STG_ROOT}/rtl/stg_pkg.sv
${STG_ROOT}/rtl/lib/stg_sync.sv
${STG_ROOT}/rtl/lib/stg_rst_sync.sv
${STG_ROOT}/rtl/lib/stg_cdc_handshake.sv
${STG_ROOT}/rtl/lib/stg_ram_1p.sv
${STG_ROOT}/rtl/lib/stg_ram_2p.sv
${STG_ROOT}/rtl/stg_crc16.sv
${STG_ROOT}/rtl/stg_crc32c.sv
${STG_ROOT}/rtl/stg_chan_dec_bit.sv
${STG_ROOT}/rtl/stg_chan_dec.sv
${STG_ROOT}/rtl/stg_chan_enc.sv
${STG_ROOT}/rtl/stg_frame_proc_chan.sv
${STG_ROOT}/rtl/stg_frame_proc.sv
${STG_ROOT}/rtl/stg_time_base_init.sv
${STG_ROOT}/rtl/stg_time_base.sv
${STG_ROOT}/rtl/stg_clock_sync_sort.sv
${STG_ROOT}/rtl/stg_clock_sync.sv
${STG_ROOT}/rtl/stg_media_access_dyn.sv
${STG_ROOT}/rtl/stg_media_access.sv
${STG_ROOT}/rtl/stg_poc_cfg_check.sv
${STG_ROOT}/rtl/stg_poc_wakeup.sv
${STG_ROOT}/rtl/stg_poc_candidate.sv
${STG_ROOT}/rtl/stg_poc.sv
${STG_ROOT}/rtl/stg_membership.sv
${STG_ROOT}/rtl/stg_msg_pkg.sv
${STG_ROOT}/rtl/stg_msg_prio_enc.sv
${STG_ROOT}/rtl/stg_msg_table.sv
${STG_ROOT}/rtl/stg_msg_codec.sv
${STG_ROOT}/rtl/stg_msg_ecc.sv
${STG_ROOT}/rtl/stg_msg_arbiter.sv
${STG_ROOT}/rtl/stg_msg_locks.sv
${STG_ROOT}/rtl/stg_msg_fetch.sv
${STG_ROOT}/rtl/stg_msg_match.sv
${STG_ROOT}/rtl/stg_msg_fifo.sv
${STG_ROOT}/rtl/stg_msg_commit.sv
${STG_ROOT}/rtl/stg_msg_xfer.sv
${STG_ROOT}/rtl/stg_msg_host.sv
${STG_ROOT}/rtl/stg_msg_handler.sv
${STG_ROOT}/rtl/stg_guardian_pkg.sv
${STG_ROOT}/rtl/stg_guardian_pulse.sv
${STG_ROOT}/rtl/stg_guardian_mon.sv
${STG_ROOT}/rtl/stg_guardian_watch.sv
${STG_ROOT}/rtl/stg_guardian_time.sv
${STG_ROOT}/rtl/stg_guardian_span.sv
${STG_ROOT}/rtl/stg_guardian_sync.sv
${STG_ROOT}/rtl/stg_guardian_window.sv
${STG_ROOT}/rtl/stg_guardian_regs.sv
${STG_ROOT}/rtl/stg_guardian.sv
${STG_ROOT}/rtl/stg_host_if_axi.sv
${STG_ROOT}/rtl/stg_host_if_timers.sv
${STG_ROOT}/rtl/stg_host_if_status.sv
${STG_ROOT}/rtl/stg_host_if_ecc.sv
${STG_ROOT}/rtl/stg_host_if_regs.sv
${STG_ROOT}/rtl/stg_host_if.sv
${STG_ROOT}/rtl/stg_ttcc.sv
