#!/usr/bin/env python3
"""Cycle model of the RX merge that prints the lane queue depth each traffic pattern needs."""

import random

# Beats at which flits 0 to 4 of a codeword end
FLIT_END_BEATS = [6, 12, 19, 25, 31]
CODEWORD_BEATS = 34
LANES = 8
SKEW_MAX = 110  # beats, decoder buffer and aligner together


def back_to_back(lanes, codewords, skew=None):
    """First beat of every codeword, codewords back to back from each lane's skew."""
    skew = skew or [0] * lanes
    return [[skew[lane] + codeword * CODEWORD_BEATS for codeword in range(codewords)]
            for lane in range(lanes)]


def depth_needed(starts, kind_of):
    """Most entries one lane holds when a flit is written, counting that flit.

    A flit leaving in the same cycle still counts, as in the bound checker.

    starts[lane][codeword] is the cycle of the codeword's first beat, and the
    decoder sends one beat per cycle. kind_of(lane, slot, codeword) gives the
    pairing class of a flit; two flits of one class cannot leave together, as
    two DATA flits of one bank cannot. None pairs with everything.
    """
    events = []
    for lane, lane_starts in enumerate(starts):
        for codeword, start in enumerate(lane_starts):
            for slot, beat in enumerate(FLIT_END_BEATS):
                events.append((start + beat, lane, slot, codeword))
    events.sort()

    queues = [[] for _ in starts]
    deepest = 0
    cycle = 0
    index = 0
    while index < len(events) or any(queues):
        # Merge: lowest slot first, then lowest lane, and a second flit that pairs
        popped = []
        heads = sorted((queue[0][0], lane) for lane, queue in enumerate(queues) if queue)
        if heads:
            first = heads[0][1]
            first_kind = queues[first][0][1]
            second = next((lane for _, lane in heads[1:]
                           if first_kind is None or queues[lane][0][1] != first_kind), None)
            popped.append(first)
            if second is not None:
                popped.append(second)

        # Flits completed in this cycle are written at its end
        while index < len(events) and events[index][0] == cycle:
            _, lane, slot, codeword = events[index]
            index += 1
            deepest = max(deepest, len(queues[lane]) + 1)
            queues[lane].append((slot, kind_of(lane, slot, codeword)))
        for lane in popped:
            queues[lane].pop(0)
        cycle += 1
    return deepest


def spread(lane, slot, codeword):
    return (lane + LANES * slot) % 4


# SLOT ALTERNATION
# Every lane's kind sequence obeys the sprayer rule: no kind in two
# consecutive slots. Kinds 0 to 5 stand for the four banks, NAK and INIT.
def alternating(rng, slots, kinds):
    sequence = []
    previous = None
    for _ in range(slots):
        choices = [kind for kind in kinds if kind is None or kind != previous]
        previous = rng.choice(choices)
        sequence.append(previous)
    return sequence


def obeys_rule(sequence):
    return all(a is None or a != b for a, b in zip(sequence, sequence[1:]))


def random_starts(rng, lanes, codewords):
    starts = []
    for _ in range(lanes):
        cycle = rng.randrange(SKEW_MAX + 1)
        lane_starts = []
        for _ in range(codewords):
            lane_starts.append(cycle)
            cycle += CODEWORD_BEATS + (0 if rng.random() < 0.7 else rng.randrange(1, 8))
        starts.append(lane_starts)
    return starts


KIND_SETS = [[0, 1], [0, 1, 2, 3, 4, 5, None], [0, 1, 2], [0, 4, 5]]


def random_trials(seed, trials, codewords):
    rng = random.Random(seed)
    worst = 0
    for trial in range(trials):
        lanes = rng.choice([7, 8])
        if trial % 2:
            starts = random_starts(rng, lanes, codewords)
        else:
            skew = [rng.choice([0, 6, 12, 19, 25, 31, 34, 40, 46]) + rng.randrange(3) for _ in range(lanes)]
            starts = back_to_back(lanes, codewords, skew)
        kinds = KIND_SETS[trial % len(KIND_SETS)]
        sequences = [alternating(rng, 5 * codewords, kinds) for _ in range(lanes)]
        worst = max(worst, depth_needed(starts, lambda l, s, c: sequences[l][5 * c + s]))
    return worst


def searched(seed, restarts, steps, codewords):
    """Local search that moves one lane's skew or one flit's kind at a time toward a deeper queue."""
    rng = random.Random(seed)
    worst = 0
    for _ in range(restarts):
        starts = random_starts(rng, LANES, codewords)
        sequences = [alternating(rng, 5 * codewords, [0, 1, 2]) for _ in range(LANES)]
        best = depth_needed(starts, lambda l, s, c: sequences[l][5 * c + s])
        for _ in range(steps):
            trial_starts = [list(lane) for lane in starts]
            trial_sequences = [list(lane) for lane in sequences]
            lane = rng.randrange(LANES)
            if rng.random() < 0.5:
                shift = rng.randrange(-5, 6)
                trial_starts[lane] = [max(0, start + shift) for start in trial_starts[lane]]
            else:
                trial_sequences[lane][rng.randrange(5 * codewords)] = rng.choice([0, 1, 2, None])
                if not obeys_rule(trial_sequences[lane]):
                    continue
            depth = depth_needed(trial_starts, lambda l, s, c: trial_sequences[l][5 * c + s])
            if depth >= best:
                starts, sequences, best = trial_starts, trial_sequences, depth
        worst = max(worst, best)
    return worst


def main():
    print("pattern                                              entries")
    aligned = back_to_back(LANES, 40)
    rows = [
        ("every lane pairs", lambda: depth_needed(aligned, spread)),
        ("slot 0 unpaired on all lanes in every codeword",
         lambda: depth_needed(aligned, lambda l, s, c: 0 if s == 0 else spread(l, s, c))),
    ]
    for rounds in range(1, 8):
        rows.append((f"{rounds} slot rounds unpaired on all lanes, then pairing",
                     lambda r=rounds: depth_needed(aligned, lambda l, s, c: 0 if 5 * c + s < r else spread(l, s, c))))
    for unpaired in (5, 6, 7):
        rows.append((f"one bank on {unpaired} lanes for 40 codewords",
                     lambda n=unpaired: depth_needed(aligned, lambda l, s, c: 0 if l < n else 1 + (l + s) % 3)))
    rows.append(("one bank on all 8 lanes for 40 codewords", lambda: depth_needed(aligned, lambda l, s, c: 0)))
    rows.append(("two kinds alternating on all 8 lanes, in step",
                 lambda: depth_needed(aligned, lambda l, s, c: (5 * c + s) % 2)))
    rows.append(("alternation rule, 2000 random skews and kinds",
                 lambda: random_trials(1, 2000, 24)))
    rows.append(("alternation rule, search from 100 starting points",
                 lambda: searched(2, 100, 150, 16)))
    for name, run in rows:
        print(f"{name:52s} {run()}")


if __name__ == "__main__":
    main()
