rtl/mly_pkg.sv
rtl/mly_ram_1r1w.sv
rtl/mly_ram_sp.sv
rtl/mly_fifo.sv
rtl/mly_fifo_ram.sv
rtl/mly_rr_arb.sv
rtl/mly_csr_counters.sv
rtl/mly_csr.sv
rtl/mly_ctxm_pkg.sv
rtl/mly_embr_pkg.sv
rtl/mly_ftab_pkg.sv
rtl/mly_tcpt_pkg.sv
rtl/mly_out_pkg.sv
rtl/mly_host.sv
rtl/mly_key_canon.sv
rtl/mly_key_hash.sv
rtl/mly_key.sv
rtl/mly_embr_set.sv
rtl/mly_embr.sv
rtl/mly_pstore.sv
rtl/mly_parse_sum.sv
rtl/mly_parse_csum.sv
rtl/mly_parse_tcpopt.sv
rtl/mly_parse_hdr.sv
rtl/mly_parse.sv
rtl/mly_tcpt_core.sv
rtl/mly_tcpt_ctl.sv
rtl/mly_tcpt_ends.sv
rtl/mly_tcpt_queue.sv
rtl/mly_tcpt.sv
rtl/mly_ftab_rf.sv
rtl/mly_ftab_free.sv
rtl/mly_ftab_desc.sv
rtl/mly_ftab_bad.sv
rtl/mly_ftab_hint.sv
rtl/mly_ftab_bits.sv
rtl/mly_ftab_rd.sv
rtl/mly_ftab_wr.sv
rtl/mly_ftab_cmd.sv
rtl/mly_ftab_victim.sv
rtl/mly_ftab_ev.sv
rtl/mly_ftab_fetch.sv
rtl/mly_ftab_done.sv
rtl/mly_ftab_inq.sv
rtl/mly_ftab_wb.sv
rtl/mly_ftab_out.sv
rtl/mly_ftab_entry.sv
rtl/mly_ftab_issue.sv
rtl/mly_ftab.sv
rtl/mly_out_in.sv
rtl/mly_out_queue.sv
rtl/mly_out_fetch.sv
rtl/mly_out_rdbuf.sv
rtl/mly_out_align.sv
rtl/mly_out_ovf.sv
rtl/mly_out.sv
rtl/mly_ctxm_refs.sv
rtl/mly_ctxm_ift.sv
rtl/mly_ctxm_tm.sv
rtl/mly_ctxm_cache.sv
rtl/mly_ctxm_rel.sv
rtl/mly_ctxm_drain.sv
rtl/mly_ctxm_rsp.sv
rtl/mly_ctxm_cells.sv
rtl/mly_ctxm_treq.sv
rtl/mly_ctxm_tab.sv
rtl/mly_ctxm_retry.sv
rtl/mly_ctxm_full.sv
rtl/mly_ctxm_ret.sv
rtl/mly_ctxm_lk.sv
rtl/mly_ctxm.sv
rtl/mly_age_check.sv
rtl/mly_age_fence.sv
rtl/mly_age.sv
rtl/mly_age_tab.sv
rtl/mly_sbuf_pool.sv
rtl/mly_sbuf_quota.sv
rtl/mly_sbuf_ps.sv
rtl/mly_sbuf_wr.sv
rtl/mly_sbuf_rd.sv
rtl/mly_sbuf_cmp.sv
rtl/mly_sbuf_evict.sv
rtl/mly_sbuf_bad.sv
rtl/mly_sbuf.sv
rtl/mly_reasm_pkg.sv
rtl/mly_reasm_range.sv
rtl/mly_reasm_alloc.sv
rtl/mly_reasm_copy.sv
rtl/mly_reasm_cmp.sv
rtl/mly_reasm_ret.sv
rtl/mly_reasm_meta.sv
rtl/mly_reasm_load.sv
rtl/mly_reasm_wb.sv
rtl/mly_reasm_rows.sv
rtl/mly_reasm_slots.sv
rtl/mly_reasm_decide.sv
rtl/mly_reasm_share.sv
rtl/mly_reasm_park.sv
rtl/mly_reasm_accept.sv
rtl/mly_reasm_position.sv
rtl/mly_reasm_result.sv
rtl/mly_reasm_request.sv
rtl/mly_reasm_count.sv
rtl/mly_reasm.sv
rtl/mly_top.sv
