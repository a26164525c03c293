from tb_alq_secded import encoder  # noqa: F401
