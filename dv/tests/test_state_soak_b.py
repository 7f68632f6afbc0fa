"""test_state_soak at the suite's second seed (dv/run.py TESTS): the same traffic, events and
checks; a module of its own so that its simulation has its own run folder."""

import pyuvm

from dv.tests.test_state_soak import FlStateSoakTest


@pyuvm.test()
class FlStateSoakBTest(FlStateSoakTest):
    SEED = 722
