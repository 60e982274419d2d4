"""hce_secded_enc and hce_secded_dec: every single and every double bit error.

Rules checked (common-cell interface): the codeword has DataWidth + R bits with R the check
bits of the shared package (7 for 32 data bits, 8 for 64, 9 for 128); with no error the data
comes back and no flag is raised; every single-bit error, at every codeword position, is
corrected (data back, err_corr_o = 1, err_uncorr_o = 0); every double-bit error, at every pair
of positions, is flagged uncorrectable (err_uncorr_o = 1, err_corr_o = 0, never taken for a
single error and "corrected"); the all-zero and all-one words are not valid codewords: the
decoder flags them uncorrectable (err_uncorr_o = 1, err_corr_o = 0), and no data word encodes
to either of them among those tried (the all-zero and all-one data words included).
"""

import cocotb
from cocotb.triggers import Timer

from cc_util import param, rng_for


def check_bits(data_w):
    """Smallest r with 2^(r-1) >= data_w + r (the rule of the shared package)."""
    r = 2
    while (1 << (r - 1)) < data_w + r:
        r += 1
    return r


async def apply(dut, data, mask):
    dut.data_i.value = data
    dut.mask_i.value = mask
    await Timer(1, unit="ns")
    return (int(dut.code_o.value), int(dut.dec_data_o.value), int(dut.err_corr_o.value),
            int(dut.err_uncorr_o.value))


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def secded_all_single_and_double(dut):
    dw = param(dut, "DataWidth")
    rng = rng_for(dut)
    cw = dw + check_bits(dw)
    assert len(dut.code_o) == cw, f"codeword {len(dut.code_o)} bits, expected {cw}"
    full_d = (1 << dw) - 1
    full_c = (1 << cw) - 1
    errors = []
    words = [0, full_d, 0x5555555555555555 & full_d, rng.getrandbits(dw), rng.getrandbits(dw)]
    for data in words:
        code, out, corr, unc = await apply(dut, data, 0)
        if (out, corr, unc) != (data, 0, 0):
            errors.append(f"clean {data:#x}: data {out:#x} corr {corr} uncorr {unc}")
        if code in (0, full_c):
            kind = "zero" if code == 0 else "one"
            errors.append(f"data {data:#x} encodes to the all-{kind} word")
        for i in range(cw):
            _, out, corr, unc = await apply(dut, data, 1 << i)
            if (out, corr, unc) != (data, 1, 0):
                errors.append(f"single error at bit {i} of data {data:#x}: data {out:#x} "
                              f"corr {corr} uncorr {unc}")
    pairs = 0
    for i in range(cw):
        for j in range(i + 1, cw):
            data = rng.getrandbits(dw)
            _, out, corr, unc = await apply(dut, data, (1 << i) | (1 << j))
            pairs += 1
            if (corr, unc) != (0, 1):
                errors.append(f"double error at bits {i},{j} of data {data:#x}: corr {corr} "
                              f"uncorr {unc}")
    assert pairs == cw * (cw - 1) // 2
    # The all-zero and all-one words presented to the decoder.
    for name, word in (("all-zero", 0), ("all-one", full_c)):
        code, _, _, _ = await apply(dut, 0, 0)
        _, _, corr, unc = await apply(dut, 0, code ^ word)
        if (corr, unc) != (0, 1):
            errors.append(f"{name} word not flagged uncorrectable: corr {corr} uncorr {unc}")
        dut._log.info(f"{name} word: corr {corr} uncorr {unc}")
    dut._log.info(f"{cw}-bit code: {len(words) * cw} single and {pairs} double errors tried")
    for e in errors[:20]:
        dut._log.error(e)
    assert not errors, f"{len(errors)} SECDED errors, first: {errors[0]}"
