"""cocotb module: read DMA output status on beats without poison, behind whole held beats."""

import pyuvm

from tc_rdma_status_chain import HceRdmaStatusChainTest
from tc_rdma_status_cust import HceRdmaStatusCustTest
from tc_rdma_status_first import HceRdmaStatusFirstTest

pyuvm.test()(HceRdmaStatusFirstTest)
pyuvm.test()(HceRdmaStatusCustTest)
pyuvm.test()(HceRdmaStatusChainTest)
