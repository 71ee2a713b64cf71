`verilator_config

// the index streamer test samples the run-ahead distance
public_flat_rw -module "abx_index_streamer" -var "distance"

// the writeback test starts its counters just below the carry into the upper half
public_flat_rw -module "abx_writeback_counters" -var "low_q"
public_flat_rw -module "abx_writeback_counters" -var "top_q"
