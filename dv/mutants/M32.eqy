# The controller, the sequencer, the read pipeline and the write-back are flattened
# into bgn_sch. The other units, the queues and the write-back store are black
# boxes, so their inputs are proved equal and their outputs taken as equal. The
# read pipeline and the write-back stay in, because a black-box pin on the run
# flag would cut the flag off from the controller state.
[gold]
read_slang -Irtl/include -f rtl/common/common.f -f rtl/sch/sch.f --top bgn_sch --blackboxed-module bgn_sch_v2c --blackboxed-module bgn_sch_mem --blackboxed-module bgn_sch_vnu --blackboxed-module bgn_sch_syn --blackboxed-module bgn_sch_slot --blackboxed-module bgn_sch_queue --blackboxed-module bgn_ram_1r1w
hierarchy -top bgn_sch
proc
flatten
memory_map
opt_clean

[gate]
read_slang -Imutant/rtl/include -f mutant/rtl/common/common.f -f mutant/rtl/sch/sch.f --top bgn_sch --blackboxed-module bgn_sch_v2c --blackboxed-module bgn_sch_mem --blackboxed-module bgn_sch_vnu --blackboxed-module bgn_sch_syn --blackboxed-module bgn_sch_slot --blackboxed-module bgn_sch_queue --blackboxed-module bgn_ram_1r1w
hierarchy -top bgn_sch
proc
flatten
memory_map
opt_clean

# The stage-D flag and the busy and flush-done nets differ during reset, so they
# are not cut points. The controller state and the sequencer enable stay inside
# the same partition, because only the state shows that the enable is low at the
# first edge after reset.
[match bgn_sch]
gold-nomatch u_seq.d_valid_q
gold-nomatch u_seq.seq_busy
gold-nomatch seq_busy
gold-nomatch u_ctl.seq_busy
gold-nomatch u_ctl.flush_done
gold-nomatch u_ctl.state_q
gold-nomatch u_ctl.ctl_live
gold-nomatch ctl_live
gold-nomatch u_seq.seq_enable

# Outputs that read the controller state are proved in one partition
[partition bgn_sch]
merge ctl_start,sch_cmd_ready,sch_idle,sch_llr_cfg_load,sch_res_valid,u_ctl.accept,u_ctl.ctl_cnu_flush,u_ctl.ctl_degree0,u_ctl.ctl_degree1,u_ctl.ctl_slot,u_ctl.ctl_stop,u_ctl.ctl_stop_layer,u_ctl.ctl_tests_done,u_ctl.flush_count_q,u_ctl.from_page_q,u_ctl.kill_now,u_ctl.load_cap_q,u_ctl.load_idx_q,u_ctl.sch_soft_slot_claim,u_ctl.slot_valid_q,u_ctl.status_q,u_ctl.test_end,u_ctl.tok_cancel_q,u_ctl.tok_req_q,u_seq.a_active_q,u_seq.a_edge_q,u_seq.a_group_idx_q,u_seq.a_group_q,u_seq.a_layer_q,u_seq.adv,u_seq.b_valid_q,u_seq.c_valid_q,u_seq.e_valid_q,u_seq.f_fire,u_seq.f_valid_q

[strategy sat]
use sat
depth 5

# A held stage keeps the differing flag for any number of cycles, so k-induction
# finds no bound for the partitions of the controller state. PDR finds their
# invariant instead.
[strategy pdr]
use sby
engine abc pdr
