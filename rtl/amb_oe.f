rtl/common/amb_ram_sp.v
rtl/common/amb_sync.v
rtl/common/amb_reset_sync.v
rtl/common/amb_fifo.v
rtl/amb_rx_mac.v
rtl/amb_oe_parser.v
rtl/amb_oe_receive.v
rtl/amb_oe_deliver.v
rtl/amb_oe_accept_find.v
rtl/amb_oe_accept_desc.v
rtl/amb_oe_accept_fill.v
rtl/amb_oe_accept_store.v
rtl/amb_oe_accept_walker.v
rtl/amb_oe_gate_queue.v
rtl/amb_oe_accept.v
rtl/amb_oe_conn.v
rtl/amb_oe_sched.v
rtl/amb_oe_tx_payload.v
rtl/amb_oe_tx_xgmii.v
rtl/amb_oe_tx.v
rtl/amb_oe_regs_fifo.v
rtl/amb_oe_regs_raw.v
rtl/amb_oe_regs_entries.v
rtl/amb_oe_regs_counters.v
rtl/amb_oe_regs.v
rtl/amb_oe.v
