from test_abx_gather_issue import range_errors_and_abort, reset_mid_traffic, rows_and_markers

__all__ = ["range_errors_and_abort", "reset_mid_traffic", "rows_and_markers"]
