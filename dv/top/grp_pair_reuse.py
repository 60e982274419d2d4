"""cocotb module: a freed lane of a dual-lane core takes new work beside a running job."""

import pyuvm

from tc_pair_lane_reuse import HcePairLaneReuseTest

pyuvm.test()(HcePairLaneReuseTest)
