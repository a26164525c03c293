import pytest
from sim_util import run_sim

SYN_SRAM = [
    "rtl/common/syn/alq_sram_macro.sv",
    "rtl/common/syn/alq_sram_sp.sv",
    "rtl/common/alq_chk_arm.sv",
    "rtl/common/alq_sram_sp_chk.sv",
    "dv/tests/common/asap7_macro_models.sv",
]
SYN_RF = [
    "rtl/common/syn/alq_rf_macro.sv",
    "rtl/common/syn/alq_rf_1r1w.sv",
    "dv/tests/common/asap7_macro_models.sv",
]


@pytest.mark.parametrize("depth, width", [(64, 40), (5, 3), (2048, 288)])
def test_sram_model(depth, width):
    run_sim(
        toplevel="alq_sram_sp",
        test_module="tb_alq_sram_sp",
        build_dir=f"build/common/sram_model_{depth}x{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
        seed=depth + width,
    )


@pytest.mark.parametrize("depth, width", [(256, 496), (2048, 288), (100, 8), (600, 70)])
def test_sram_synthesis_view(depth, width):
    run_sim(
        toplevel="alq_sram_sp",
        test_module="tb_alq_sram_sp",
        build_dir=f"build/common/sram_syn_{depth}x{width}",
        sources=SYN_SRAM,
        parameters={"DEPTH": depth, "WIDTH": width},
        seed=depth * 3 + width,
        common_list=False,
    )


@pytest.mark.parametrize("depth, width, mask", [(64, 40, 1), (7, 9, 0), (256, 239, 1)])
def test_rf_model(depth, width, mask):
    run_sim(
        toplevel="alq_rf_1r1w",
        test_module="tb_alq_rf_1r1w",
        build_dir=f"build/common/rf_model_{depth}x{width}_{mask}",
        parameters={"DEPTH": depth, "WIDTH": width, "WRITE_MASK": mask},
        seed=depth + width + mask,
    )


@pytest.mark.parametrize("depth, width, mask", [(256, 239, 1), (48, 20, 0), (300, 130, 1)])
def test_rf_synthesis_view(depth, width, mask):
    run_sim(
        toplevel="alq_rf_1r1w",
        test_module="tb_alq_rf_1r1w",
        build_dir=f"build/common/rf_syn_{depth}x{width}_{mask}",
        sources=SYN_RF,
        parameters={"DEPTH": depth, "WIDTH": width, "WRITE_MASK": mask},
        seed=depth * 3 + width + mask,
        common_list=False,
    )
