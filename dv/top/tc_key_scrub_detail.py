"""A double-bit error in an idle key slot: the failed fetch's detail names the failing word.

The case of HceKeyScrubUncorrTest (tc_key_scrub_uncorr.py), with the completion record's
detail address checked as well: RAS unit microarchitecture ("Error word and record"): the
error word of a KEY error carries {slot, word} in bits 15:0, and a record's detail is the
error word of its job's first error, so the ST_ECC_KEY record's address is the word the
scrubber reported (a word of the loaded slot, never 0: the slot is not 0).
"""

from tc_key_scrub_uncorr import HceKeyScrubUncorrTest


class HceKeyScrubDetailTest(HceKeyScrubUncorrTest):
    """The ST_ECC_KEY record's detail carries the failing key word."""

    def check_detail_addr(self, rec, word, words, slot):
        addr = rec.detail & 0xFFFF
        if addr not in ({word} if word is not None else words):
            self.error(f"{rec.describe()}: detail address 0x{addr:x}, expected the word the "
                       f"walk found ({word}) or else a word of slot {slot}")
