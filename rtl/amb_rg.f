rtl/common/amb_ram_sp.v
rtl/common/amb_sync.v
rtl/common/amb_reset_sync.v
rtl/common/amb_fifo.v
rtl/amb_rx_mac.v
rtl/amb_instr_lookup.v
rtl/amb_price_scale.v
rtl/amb_rg_delay.v
rtl/amb_rg_parser.v
rtl/amb_rg_extract_capture.v
rtl/amb_rg_extract_fields.v
rtl/amb_rg_extract.v
rtl/amb_rg_state_update.v
rtl/amb_rg_state.v
rtl/amb_rg_check.v
rtl/amb_rg_verdict.v
rtl/amb_rg_regs.v
rtl/amb_rg.v
