from test_abx_gather_issue import (job_ends_apart, job_ends_together, range_errors_and_abort,
                                   reset_mid_traffic, rows_and_markers,
                                   sampled_and_unsampled_interleaved)

__all__ = ["job_ends_apart", "job_ends_together", "range_errors_and_abort", "reset_mid_traffic",
           "rows_and_markers", "sampled_and_unsampled_interleaved"]
