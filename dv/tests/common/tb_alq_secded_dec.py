from tb_alq_secded import double_flips, poison, single_flips  # noqa: F401
