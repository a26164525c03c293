from tb_alq_credit import sender_counts_credits  # noqa: F401
