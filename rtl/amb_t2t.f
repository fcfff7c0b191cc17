rtl/common/amb_ram_sp.v
rtl/common/amb_sync.v
rtl/common/amb_reset_sync.v
rtl/amb_regs.v
rtl/amb_table_access.v
rtl/amb_rx_mac.v
rtl/amb_hdr_parser.v
rtl/amb_fx_capture.v
rtl/amb_fx_frame.v
rtl/amb_fx_fields.v
rtl/amb_field_extract.v
rtl/amb_price_scale.v
rtl/amb_instr_lookup.v
rtl/amb_instr_state.v
rtl/amb_rule_engine.v
rtl/amb_commit_ctrl.v
rtl/amb_order_builder.v
rtl/amb_tx_mac.v
rtl/amb_t2t.v
