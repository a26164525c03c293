from tb_alq_credit import receiver_returns_credits  # noqa: F401
