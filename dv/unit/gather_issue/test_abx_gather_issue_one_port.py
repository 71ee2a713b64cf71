from test_abx_gather_issue import range_errors_and_abort, rows_and_markers

__all__ = ["range_errors_and_abort", "rows_and_markers"]
