// ============================================================================
// cfx_top.f : default build file list
// ============================================================================
// Read with -F, so paths are relative to this file. One file per line, sorted
// within its unit folder section. A new unit folder gets its own section ahead
// of the top section.

+incdir+include

// ---- common ----------------------------------------------------------------
common/cfx_clock_gate.v
common/cfx_fifo.v
common/cfx_ram_macro.v
common/cfx_ram_sp.v
common/cfx_ram_tiles.v
common/cfx_regfile.v

// ---- rx --------------------------------------------------------------------
rx/cfx_rx_hash.v
rx/cfx_rx_ingress.v
rx/cfx_rx_pbuf.v
rx/cfx_rx_rows.v

// ---- login -----------------------------------------------------------------
login/cfx_login_cam.v
login/cfx_login_cmd.v
login/cfx_login_hash.v
login/cfx_login_live.v
login/cfx_login_seq_count.v
login/cfx_login_table.v

// ---- lookup ----------------------------------------------------------------
lookup/cfx_xlookup.v
lookup/cfx_xlookup_cam.v
lookup/cfx_xlookup_compare.v
lookup/cfx_xlookup_decide.v
lookup/cfx_xlookup_free.v
lookup/cfx_xlookup_pending.v
lookup/cfx_xlookup_wbuf.v
lookup/cfx_xlookup_watch.v

// ---- tracker ---------------------------------------------------------------
+incdir+tracker
tracker/cfx_seq_tracker.v
tracker/cfx_tracker_decide.v
tracker/cfx_tracker_fence.v
tracker/cfx_tracker_end.v
tracker/cfx_tracker_events.v
tracker/cfx_tracker_free_list.v
tracker/cfx_tracker_header.v
tracker/cfx_tracker_host.v
tracker/cfx_tracker_issue.v
tracker/cfx_tracker_operands.v
tracker/cfx_tracker_store.v
tracker/cfx_tracker_terminate.v
tracker/cfx_tracker_timer.v
tracker/cfx_tracker_transmit.v

// ---- place -----------------------------------------------------------------
place/cfx_place.v
place/cfx_place_addr.v
place/cfx_place_aw.v
place/cfx_place_command.v
place/cfx_place_event.v
place/cfx_place_frame.v
place/cfx_place_intake.v
place/cfx_place_load.v
place/cfx_place_plan.v
place/cfx_place_ring.v
place/cfx_place_rows.v
place/cfx_place_wgen.v

// ---- host ------------------------------------------------------------------
host/cfx_cmd_exec.v
host/cfx_cmd_fetch.v
host/cfx_cpl_writer.v
host/cfx_host_queues.v
host/cfx_regs.v
host/cfx_uns_alloc.v

// ---- axi -------------------------------------------------------------------
axi/cfx_axi_arbiter.v
axi/cfx_axi_manager.v
axi/cfx_axi_slice.v

// ---- reclaim ---------------------------------------------------------------
reclaim/cfx_reclaim.v
reclaim/cfx_reclaim_map.v

// ---- clock -----------------------------------------------------------------

// ---- timer -----------------------------------------------------------------
timer/cfx_timer_tick.v
timer/cfx_timer_wheel.v

// ---- tx --------------------------------------------------------------------
+incdir+tx
tx/cfx_tx.v
tx/cfx_tx_align.v
tx/cfx_tx_buffer.v
tx/cfx_tx_context.v
tx/cfx_tx_fetch.v
tx/cfx_tx_frame.v
tx/cfx_tx_queue.v
tx/cfx_tx_sched.v

// ---- top -------------------------------------------------------------------
cfx_top.v
