from test_abx_gather_issue import (job_ends_apart, job_ends_together, list_backpressure,
                                   range_errors_and_abort, reset_mid_traffic, rows_and_markers,
                                   sample_jobs_between_aggregation,
                                   sampled_and_unsampled_interleaved, wide_row_addresses)

__all__ = ["job_ends_apart", "job_ends_together", "list_backpressure", "range_errors_and_abort",
           "reset_mid_traffic",
           "rows_and_markers", "sample_jobs_between_aggregation",
           "sampled_and_unsampled_interleaved", "wide_row_addresses"]
