"""Sequence that sends a list of prepared job items to the job driver, in order."""

from pyuvm import uvm_sequence


class EngJobSeq(uvm_sequence):
    """Sends `items` (EngJobItem) one after another; the driver queues them without waiting."""

    def __init__(self, name="eng_job_seq", items=()):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)
