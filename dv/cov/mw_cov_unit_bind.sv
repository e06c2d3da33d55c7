// Coverage data writers of the unit testbenches, one on each testbench top
bind mw_anc mw_cov_dump u_mw_cov_dump ();
bind mw_common_tb mw_cov_dump u_mw_cov_dump ();
bind mw_csr mw_cov_dump u_mw_cov_dump ();
bind mw_flw mw_cov_dump u_mw_cov_dump ();
bind mw_hcl mw_cov_dump u_mw_cov_dump ();
bind mw_hif mw_cov_dump u_mw_cov_dump ();
bind mw_mem mw_cov_dump u_mw_cov_dump ();
bind mw_pbf mw_cov_dump u_mw_cov_dump ();
bind mw_prs_tb mw_cov_dump u_mw_cov_dump ();
bind mw_rul mw_cov_dump u_mw_cov_dump ();
bind mw_tro mw_cov_dump u_mw_cov_dump ();
bind mw_vdt mw_cov_dump u_mw_cov_dump ();
bind mw_ver mw_cov_dump u_mw_cov_dump ();
