"""Two-chip detection on the decoder, checked burst by burst against the code reference."""

import cocotb

from mch_tb import rs
from test_rs_decoder import Burst, bench_for, random_line

BURSTS = 1000
TARGET = 0.999
LineStatus = rs.LineStatus


@cocotb.test()
async def test_two_chip_detection(dut):
    bench = await bench_for(dut)
    rng = bench.rng
    bursts = []
    for _ in range(BURSTS):
        chip_a, chip_b = rng.sample(range(rs.NUM_CHIPS), 2)
        beats = rs.two_chip_error(rs.encode_line(random_line(rng)), chip_a, chip_b, rng)
        bursts.append(Burst(beats, None, f"chips {chip_a} and {chip_b}"))
    bench.send_all(bursts)
    await bench.drain()

    statuses = [output.status for output in bench.outputs[1::2]]
    detected = sum(status == LineStatus.UNCORRECTABLE for status in statuses)
    reference = sum(burst.expected.status == LineStatus.UNCORRECTABLE for burst in bursts)
    dut._log.info(
        "two-chip detection: decoder %d of %d uncorrectable (%.2f%%), reference %d",
        detected,
        BURSTS,
        100 * detected / BURSTS,
        reference,
    )

    # every burst agrees with the reference, and the target holds
    bench.finish(bursts, "two-chip detection")
    assert len(statuses) == BURSTS
    assert detected / BURSTS >= TARGET, f"{detected} of {BURSTS} reported uncorrectable"
