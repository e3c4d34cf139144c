"""Ends a cocotb regression at its first failing test.

A mutant run loads this module ahead of the test module, because one failure
is a kill and the remaining tests of the module would only cost time.
"""

from cocotb.regression import RegressionManager

_record_test_failed = RegressionManager._record_test_failed
_record_test_init_failed = RegressionManager._record_test_init_failed


def _failed_and_stop(self, *args, **kwargs):
    _record_test_failed(self, *args, **kwargs)
    self._test_queue.clear()


def _init_failed_and_stop(self, *args, **kwargs):
    _record_test_init_failed(self, *args, **kwargs)
    self._test_queue.clear()


RegressionManager._record_test_failed = _failed_and_stop
RegressionManager._record_test_init_failed = _init_failed_and_stop
