`verilator_config

// the index streamer test samples the run-ahead distance
public_flat_rw -module "abx_index_streamer" -var "distance"
