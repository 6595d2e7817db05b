+incdir+../include
-f ../common/common.f
snp_seq_srst.v
snp_seq_time.v
snp_seq_queue.v
snp_seq_request.v
snp_seq_ctx.v
snp_seq_slot.v
snp_seq_window.v
snp_seq_search_cand.v
snp_seq_search.v
snp_seq_track.v
snp_seq_gate.v
snp_seq_drx.v
snp_seq.v
