from . import fp
from .desc import *  # noqa: F401,F403
from .engine import Engine, ErrorRecord, Ring, predicted_counters
from .job import JobResult, Memory, Record, lines_of, run_job, stream_lines
from .reduce import lane_groups, mean_factor, output_row, reduce_node, reduce_nodes, weight_fixed
from .writeback import bursts_of, resolve_write_faults, rows_in_okay_bursts

fp.check_float_environment()
from .layout import Allocator, encode_rows, place_job
