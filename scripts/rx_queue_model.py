#!/usr/bin/env python3
"""Cycle model of the RX merge that prints the lane queue depth each traffic pattern needs."""

# Beats at which flits 0 to 4 of a codeword end
FLIT_END_BEATS = [6, 12, 19, 25, 31]
CODEWORD_BEATS = 34
LANES = 8


def depth_needed(lanes, codewords, bank_of):
    """Most entries one lane holds when a flit is written, counting that flit.

    A flit leaving in the same cycle still counts, as in the bound checker.

    Every lane sends its codewords back to back at zero skew. bank_of(lane,
    slot, codeword) gives the pairing class of a flit; two flits of one class
    cannot leave together, as two DATA flits of one bank cannot.
    """
    events = []
    for lane in range(lanes):
        for codeword in range(codewords):
            for slot, beat in enumerate(FLIT_END_BEATS):
                events.append((codeword * CODEWORD_BEATS + beat, lane, slot, codeword))
    events.sort()

    queues = [[] for _ in range(lanes)]
    deepest = 0
    cycle = 0
    index = 0
    while index < len(events) or any(queues):
        # Merge: lowest slot first, then lowest lane, and a second flit that pairs
        popped = []
        heads = sorted((queue[0][0], lane) for lane, queue in enumerate(queues) if queue)
        if heads:
            first = heads[0][1]
            first_class = queues[first][0][1]
            second = next((lane for _, lane in heads[1:] if queues[lane][0][1] != first_class), None)
            popped.append(first)
            if second is not None:
                popped.append(second)

        # Flits completed in this cycle are written at its end
        while index < len(events) and events[index][0] == cycle:
            _, lane, slot, codeword = events[index]
            index += 1
            deepest = max(deepest, len(queues[lane]) + 1)
            queues[lane].append((slot, bank_of(lane, slot, codeword)))
        for lane in popped:
            queues[lane].pop(0)
        cycle += 1
    return deepest


def spread(lane, slot, codeword):
    return (lane + LANES * slot) % 4


def main():
    print("pattern                                              entries")
    rows = [
        ("every lane pairs", lambda: depth_needed(LANES, 40, spread)),
        ("slot 0 unpaired on all lanes in every codeword",
         lambda: depth_needed(LANES, 40, lambda l, s, c: 0 if s == 0 else spread(l, s, c))),
    ]
    for rounds in range(1, 8):
        rows.append((f"{rounds} slot rounds unpaired on all lanes, then pairing",
                     lambda r=rounds: depth_needed(LANES, 40, lambda l, s, c: 0 if 5 * c + s < r else spread(l, s, c))))
    for unpaired in (5, 6, 7):
        rows.append((f"one bank on {unpaired} lanes for 40 codewords",
                     lambda n=unpaired: depth_needed(LANES, 40, lambda l, s, c: 0 if l < n else 1 + (l + s) % 3)))
    rows.append(("one bank on all 8 lanes for 40 codewords", lambda: depth_needed(LANES, 40, lambda l, s, c: 0)))
    for name, run in rows:
        print(f"{name:52s} {run()}")


if __name__ == "__main__":
    main()
