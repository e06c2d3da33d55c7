// Coverage data writer of the top-level build
bind mw_top mw_cov_dump u_mw_cov_dump ();
