import cocotb
from cocotb.triggers import ClockCycles
from tb_alq_ctrl import Bench


@cocotb.test()
async def prefetch_settings(dut):
    """The prefetcher registers reset to their header values, read back what was written and drive the outputs."""
    bench = Bench(dut)
    await bench.start()
    regs = bench.regs
    settings = [
        (regs.PF_CTRL, regs.PF_CTRL_ENABLE_MASK, 0, dut.ctrl_pf_enable_o),
        (regs.PF_DISTANCE, regs.PF_DISTANCE_MASK, regs.PF_DISTANCE_RESET, dut.ctrl_pf_distance_o),
        (regs.PF_THRESHOLD, regs.PF_THRESHOLD_MASK, regs.PF_THRESHOLD_RESET, dut.ctrl_pf_threshold_o),
    ]
    for offset, mask, reset, output in settings:
        assert await bench.read(offset) == reset, f"register {offset:#06x} reset value"
        assert int(output.value) == reset

    changed = 0
    for value in (0xFFFF_FFFF, 0x15, 0x2A, 1, 0):
        for offset, mask, _, output in settings:
            before = int(output.value)
            await bench.write(offset, value)
            await ClockCycles(dut.clk_i, 2)
            assert await bench.read(offset) == value & mask, f"register {offset:#06x} after writing {value:#x}"
            assert int(output.value) == value & mask, f"output of register {offset:#06x} after writing {value:#x}"
            changed += int(output.value) != before
    assert changed >= 10, f"the prefetcher settings changed only {changed} times"

    # a partial write keeps the bytes whose strobes are low
    await bench.write(regs.PF_THRESHOLD, 0x3F, strb=0x2)
    assert await bench.read(regs.PF_THRESHOLD) == 0
