from . import fp
from .desc import *  # noqa: F401,F403
from .engine import (Engine, ErrorRecord, Fetch, Ring, fetch_slot, head_slots, pick_identities,
                     predicted_counters, run_fetch)
from .job import (SAMPLE_PAD, JobResult, Memory, Record, lines_of, run_job, sample_row,
                  stream_lines)
from .reduce import lane_groups, mean_factor, output_row, reduce_node, reduce_nodes, weight_fixed
from .sample import NodePicks, node_picks, sampled_degree, threefry2x32, uniforms
from .writeback import bursts_of, resolve_write_faults, rows_in_okay_bursts

fp.check_float_environment()
from .layout import Allocator, encode_rows, place_job
