`verilator_config
// Signals read by the miss-rate run for its statistics, never for pass or fail
public_flat_rd -module "mw_flw_miss" -var "active"
public_flat_rd -module "mw_flw_miss" -var "phase"
public_flat_rd -module "mw_flw_miss" -var "slot_ready"
public_flat_rd -module "mw_flw_miss" -var "dir_write_out"
public_flat_rd -module "mw_flw_write" -var "pev_used"
public_flat_rd -module "mw_flw_park" -var "count"
public_flat_rd -module "mw_flw" -var "up_valid"
public_flat_rd -module "mw_flw" -var "up_ready"
public_flat_rd -module "mw_flw" -var "take_replay"
public_flat_rd -module "mw_flw" -var "fill_valid"
public_flat_rd -module "mw_mem_rdq" -var "credit"
public_flat_rd -module "mw_mem_rdq" -var "head_valid"
public_flat_rd -module "mw_mem_rdq" -var "mem_head_present"
public_flat_rd -module "mw_prs" -var "park_credits"
public_flat_rd -module "mw_prs" -var "fifo_count"
public_flat_rd -module "mw_prs" -var "fifo_rd_valid"
public_flat_rd -module "mw_prs" -var "mux_busy"
public_flat_rd -module "mw_prs" -var "mac_credit"
public_flat_rd -module "mw_prs" -var "pbf_mac_room"
public_flat_rd -module "mw_prs" -var "s1_ready"
public_flat_rd -module "mw_flw" -var "accept"
public_flat_rd -module "mw_flw" -var "fill_pick"
public_flat_rd -module "mw_flw" -var "s3_valid"
public_flat_rd -module "mw_flw" -var "s3_advance"
public_flat_rd -module "mw_anc_seq" -var "s1_emit"
public_flat_rd -module "mw_anc_seq" -var "s1_rec_valid"
public_flat_rd -module "mw_anc_seq" -var "s1_beat_valid"
public_flat_rd -module "mw_anc_seq" -var "s1_type"
public_flat_rd -module "mw_top" -var "flw_dn_valid"
public_flat_rd -module "mw_top" -var "tro_up_ready"
public_flat_rd -module "mw_top" -var "tro_dn_valid"
public_flat_rd -module "mw_top" -var "anc_up_ready"
public_flat_rd -module "mw_top" -var "ver_up_ready"
public_flat_rd -module "mw_top" -var "rul_up_ready"
public_flat_rd -module "mw_top" -var "flw_ev_ready"
