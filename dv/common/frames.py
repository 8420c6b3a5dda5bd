# ============================================================================
# frames.py
# TDD frame patterns as symbol events
# ============================================================================

from model.control import DL, UL


def frame_events(pattern, first_slot, lead=1, lag=1, per_slot=4):
    """Air-time order of the symbols of a TDD frame with downlink lead and uplink lag."""
    timed = []
    for index, kind in enumerate(pattern):
        slot = first_slot + index
        for position in range(per_slot):
            air = index * per_slot + position
            if kind == "D" or (kind == "S" and position < per_slot // 2):
                timed.append((air - lead, 0, DL, slot))
            else:
                timed.append((air + lag, 1, UL, slot))
    timed.sort()
    return [(direction, slot) for _, _, direction, slot in timed]


def frame_counts(kind, per_slot=4):
    """Downlink and uplink symbols of a slot of kind D, U or S."""
    if kind == "D":
        return per_slot, 0
    if kind == "U":
        return 0, per_slot
    return per_slot // 2, per_slot - per_slot // 2


def symbol_batches(events):
    """Events in the groups that run at the same time: a downlink and an uplink
    symbol together, two symbols of one direction one after the other."""
    index = 0
    while index < len(events):
        batch = events[index:index + 2]
        if len(batch) == 2 and batch[0][0] == batch[1][0]:
            batch = batch[:1]
        index += len(batch)
        yield batch
