"""When the read-port watchdog retires a row read, from its handshake cycles."""

LIMIT_FLOOR = 64


def stored_limit(value):
    """The limit a watchdog register keeps for a written value."""
    return max(value, LIMIT_FLOOR)


def row_read_retired(limit, presented, accepted=None, answered=None):
    """Whether a row read is retired (ROW_TIMEOUT), with a cycle counted as the one where valid and ready are high.

    presented is the first cycle its address was on AR, accepted the cycle
    of its AR handshake and answered that of the first R beat with its ID on
    its own port after it, None for none. A read retired before its AR
    handshake still takes one, and its answer is late.
    """
    limit = stored_limit(limit)
    if accepted is None or accepted - presented > limit:
        return True
    return answered is None or not accepted + 1 <= answered <= accepted + limit + 1
