import random

import pyuvm

from model import frames, ndp
from model.ndp import MASK32, crc32c
from tb import regs
from tb.env import NdpTest, TestFailure
from tb.traffic import Connection

OVERLAP_DROPS = ndp.CNT_DROP_BASE + frames.RSN_OVERLAP


def text_bytes(size, pattern=b"the quick brown fox jumps over the lazy dog "):
    return (pattern * (size // len(pattern) + 1))[:size]


def resend(connection, end, payload, seq, flags="PA", **kwargs):
    """A segment at a chosen sequence number; the connection's own numbers stay."""
    frame = connection.build(end, flags, payload=payload, seq=seq & MASK32, **kwargs)
    return frame, connection.port_of(end)


def send_data(connection, end, payload, **kwargs):
    seq = connection.seq[end]
    return seq, (connection.data(end, payload, **kwargs), connection.port_of(end))


def forge(original, changed, position):
    """changed with four bytes at position chosen so its CRC-32C equals that of original.

    For a fixed length the CRC is affine in the message bits, so the 32 bits at
    position span the difference and a 32 x 32 system over GF(2) gives them.
    """
    if len(original) != len(changed):
        raise ValueError("forge needs equal lengths")
    base = bytearray(changed)
    base[position:position + 4] = bytes(4)
    target = crc32c(original) ^ crc32c(bytes(base))
    columns = []
    for bit in range(32):
        flipped = bytearray(base)
        flipped[position + bit // 8] ^= 1 << (bit % 8)
        columns.append(crc32c(bytes(flipped)) ^ crc32c(bytes(base)))

    # elimination on rows (column value, chosen bits)
    rows = [(column, 1 << bit) for bit, column in enumerate(columns)]
    solved = []
    for pivot in range(31, -1, -1):
        index = next((i for i, (value, _) in enumerate(rows) if value >> pivot & 1), None)
        if index is None:
            continue
        value, bits = rows.pop(index)
        rows = [(v ^ value, b ^ bits) if v >> pivot & 1 else (v, b) for v, b in rows]
        solved = [(v ^ value, b ^ bits) if v >> pivot & 1 else (v, b) for v, b in solved]
        solved.append((value, bits))
    choice = 0
    remainder = target
    for value, bits in sorted(solved, key=lambda row: -row[0].bit_length()):
        if remainder >> (value.bit_length() - 1) & 1:
            remainder ^= value
            choice ^= bits
    if remainder:
        raise ValueError("forge: no solution")
    base[position:position + 4] = choice.to_bytes(4, "little")
    if crc32c(bytes(base)) != crc32c(original):
        raise ValueError("forge: CRC differs")
    return bytes(base)


class RetransTest(NdpTest):
    """Checks the model's class of chosen frames after send(); the scoreboard checks the block."""

    def outcome_of(self, frame):
        for item in reversed(self.env.scoreboard.outcomes):
            if item.frame == frame:
                return item.outcome
        raise TestFailure("frame not sent")

    def expect(self, entry, action, reason=frames.RSN_NONE, kind=None):
        outcome = self.outcome_of(entry[0])
        name = frames.REASON_NAMES[outcome.reason]
        if outcome.action != action or outcome.reason != reason or (kind and outcome.kind != kind):
            raise TestFailure(f"model gives {outcome.action} {name} ({outcome.kind}), expected "
                              f"{action} {frames.REASON_NAMES[reason]} {kind or ''}")
        return outcome

    def expect_overlaps(self, count):
        predicted = self.bench.model.counters[OVERLAP_DROPS]
        if predicted != count:
            raise TestFailure(f"model counts {predicted} OVERLAP drops, expected {count}")


# COALESCED RETRANSMISSIONS

@pyuvm.test()
class CoalescedRetransTest(RetransTest):
    async def body(self):
        connection = Connection("10.30.0.1", "10.30.0.2", 42000, 80)
        await self.send(connection.handshake())
        pieces = [b"first piece of the request, ", b"then the second piece, ", b"and a third."]
        starts, traffic = [], []
        for piece in pieces:
            seq, entry = send_data(connection, 0, piece)
            starts.append(seq)
            traffic.append(entry)
        await self.send(traffic)

        # the first two with the third's record after them, then the last two ending at N
        both = resend(connection, 0, pieces[0] + pieces[1], starts[0])
        tail = resend(connection, 0, pieces[1] + pieces[2], starts[1])
        second = bytearray(pieces[1])
        second[5] ^= 0x20
        altered = resend(connection, 0, pieces[0] + bytes(second), starts[0])
        await self.send([both, altered, tail])
        self.expect(both, "forward", kind="retrans")
        self.expect(tail, "forward", kind="retrans")
        self.expect(altered, "drop", frames.RSN_OVERLAP)
        self.expect_overlaps(1)

        # a retransmitted FIN passes and changes nothing
        acknowledge = (connection.ack(1), 1)
        fin = connection.fin(0)
        fin_again = resend(connection, 0, b"", connection.seq[0] - 1, flags="FA")
        await self.send([acknowledge, (fin, 0), fin_again, (connection.fin(1), 1),
                         (connection.ack(0), 0)])
        self.expect(fin_again, "forward", kind="empty")


# LOST SEGMENT AND FAST RETRANSMIT

@pyuvm.test()
class LostSegmentTest(RetransTest):
    async def body(self):
        connection = Connection("10.30.1.1", "10.30.1.2", 42001, 80)
        await self.send(connection.handshake())
        segments = [text_bytes(100 + 7 * index, bytes([0x61 + index]) * 3 + b" segment ")
                    for index in range(10)]
        starts, traffic = [], []
        for payload in segments:
            seq, entry = send_data(connection, 0, payload)
            starts.append(seq)
            traffic.append(entry)

        # the receiver lost the first: duplicate ACKs at its start, then the fast retransmit
        duplicates = [(connection.ack(1, ack=starts[0]), 1) for _ in range(3)]
        first = resend(connection, 0, segments[0], starts[0])
        unrecorded = resend(connection, 0, segments[5], starts[5])
        await self.send(traffic + duplicates + [first, unrecorded, (connection.ack(1), 1)])
        self.expect(first, "forward", kind="retrans")
        self.expect(unrecorded, "drop", frames.RSN_OVERLAP)
        for entry in duplicates:
            self.expect(entry, "forward", kind="empty")

        # request and response with pure ACKs between, which take no record
        request = send_data(connection, 0, b"GET /index.html HTTP/1.1\r\nHost: x\r\n\r\n")[1]
        response_starts, response, replies = [], [], []
        for index in range(4):
            replies.append((connection.ack(1), 1))
            seq, entry = send_data(connection, 1, text_bytes(200 + index, b"response body "))
            response_starts.append(seq)
            response.append(entry)
            replies.append(entry)
        whole = b"".join(frames.decode(entry[0]).segment.payload for entry in response)
        last = resend(connection, 1, frames.decode(response[-1][0]).segment.payload,
                      response_starts[-1])
        coalesced = resend(connection, 1, whole, response_starts[0])
        await self.send([request] + replies + [last, coalesced, (connection.ack(0), 0)])
        self.expect(last, "forward", kind="retrans")
        outcome = self.expect(coalesced, "forward", kind="retrans")
        if len(outcome.covered.slots) != 4:
            raise TestFailure(f"model covers {outcome.covered.slots}, expected four records")
        self.expect_overlaps(1)
        await self.send(connection.close())


# FORGED CRC

@pyuvm.test()
class ForgedCrcTest(RetransTest):
    async def body(self):
        connection = Connection("10.30.2.1", "10.30.2.2", 42002, 80)
        await self.send(connection.handshake())
        model = self.bench.model
        dfa = model.dfa

        # the first record ends inside "attack", so its end state differs from a forged tail
        first_payload = b"harmless words up to att"
        forged_first = forge(first_payload, b"harmless" + bytes(4) + b"ds up to xyz", 8)
        check_forgery(dfa, model.config.start_state, first_payload, forged_first)
        start_first, first = send_data(connection, 0, first_payload)
        second = send_data(connection, 0, b"ack in the next segment")[1]
        caught = resend(connection, 0, forged_first, start_first)
        await self.send([first, second, caught])
        self.expect(caught, "drop", frames.RSN_OVERLAP)

        # four records in use: the fifth segment has none, so only the fourth's CRC is compared
        third = send_data(connection, 0, b"more data, ")[1]
        fourth_payload = b"fourth ends with att"
        start_fourth, fourth = send_data(connection, 0, fourth_payload)
        fifth = send_data(connection, 0, b"ack without a record")[1]
        sixth = send_data(connection, 0, b" and a sixth")[1]
        forged_fourth = forge(fourth_payload, b"fourth" + bytes(4) + b"s with xyz", 6)
        check_forgery(dfa, model.config.start_state, fourth_payload, forged_fourth)
        accepted = resend(connection, 0, forged_fourth, start_fourth)
        await self.send([third, fourth, fifth, sixth, accepted])

        # a limit of the specification: with no next record and no end at N only the CRC is
        # compared, so this forgery passes although it leaves the DFA in another state
        outcome = self.expect(accepted, "forward", kind="retrans")
        if not outcome.differs or outcome.covered.next_slot is not None or outcome.covered.at_n:
            raise TestFailure("model did not take the forged fourth segment as CRC-only")

        # a last record ending at N is compared with the direction's own state
        acknowledge = (connection.ack(1), 1)
        last_payload = b"last one ends with att"
        forged_last = forge(last_payload, b"last" + bytes(4) + b" ends with xyz", 4)
        check_forgery(dfa, model.config.start_state, last_payload, forged_last)
        start_last, last = send_data(connection, 0, last_payload)
        caught_at_n = resend(connection, 0, forged_last, start_last)
        await self.send([acknowledge, last, caught_at_n])
        outcome = self.expect(caught_at_n, "drop", frames.RSN_OVERLAP)
        if not outcome.covered.at_n:
            raise TestFailure("model did not take the forged last segment as ending at N")
        self.expect_overlaps(2)
        await self.send([(connection.ack(1), 1)] + connection.close())


def check_forgery(dfa, start, original, forged):
    if crc32c(original) != crc32c(forged) or original == forged:
        raise TestFailure("forged payload does not keep the CRC")
    original_state, original_matches = dfa.scan(start, original)
    forged_state, forged_matches = dfa.scan(start, forged)
    if original_state == forged_state or forged_matches:
        raise TestFailure("forged payload keeps the DFA state or matches a rule")


# SEQUENCE WRAP

@pyuvm.test()
class SequenceWrapTest(RetransTest):
    async def body(self):
        connection = Connection("10.30.3.1", "10.30.3.2", 42003, 80,
                                isn=(0xFFFFFFDE, 0xFFFFFFFA))
        await self.send(connection.handshake())

        # in order across the wrap in both directions
        traffic = []
        for piece in (b"abcdef", b"ghijkl", b"mnopqr"):
            traffic += [send_data(connection, 0, piece)[1], (connection.ack(1), 1)]
        traffic += [send_data(connection, 1, b"server crosses zero")[1], (connection.ack(0), 0)]
        await self.send(traffic)

        # records straddling zero, unacknowledged
        starts, traffic = [], []
        for piece in (b"0123456", b"789abcd", b"efghijk"):
            seq, entry = send_data(connection, 0, piece)
            starts.append(seq)
            traffic.append(entry)
        if not starts[2] > starts[0] > 1 << 31:
            raise TestFailure(f"records at {starts} do not straddle zero")
        middle = resend(connection, 0, b"789abcd", starts[1])
        last = resend(connection, 0, b"efghijk", starts[2])
        coalesced = resend(connection, 0, b"0123456789abcdefghijk", starts[0])
        crossing = resend(connection, 0, b"efghijk and past N", starts[2])
        await self.send(traffic + [middle, last, coalesced, crossing])
        self.expect(middle, "forward", kind="retrans")
        self.expect(last, "forward", kind="retrans")
        self.expect(coalesced, "forward", kind="retrans")
        self.expect(crossing, "drop", frames.RSN_OVERLAP)

        # ahead in the window is held, far ahead is out of window
        held = resend(connection, 0, b"ahead", connection.seq[0] + 100)
        far = resend(connection, 0, b"far ahead", connection.seq[0] + (1 << 30))
        bad_ack = resend(connection, 0, b"ack past N", connection.seq[0],
                         ack=(connection.seq[1] + 1000) & MASK32)
        await self.send([held, far, bad_ack])
        self.expect(far, "drop", frames.RSN_OUT_WINDOW)
        self.expect(bad_ack, "drop", frames.RSN_OUT_WINDOW)

        # RST one off, then exact, which frees the held segment
        off = (connection.rst(0, offset=-1), 0)
        exact = (connection.rst(0, offset=0), 0)
        after = (connection.build(0, "PA", payload=b"after the reset"), 0)
        await self.send([(connection.ack(1), 1), off, exact, after])
        self.expect(off, "drop", frames.RSN_RST_INEXACT)
        self.expect(exact, "forward")
        self.expect(after, "drop", frames.RSN_CLOSED)
        self.expect(held, "drop", frames.RSN_CLOSED)


# SIGNATURE IN A RETRANSMISSION

@pyuvm.test()
class RetransAlertTest(RetransTest):
    async def body(self):
        connection = Connection("10.30.4.1", "10.30.4.2", 42004, 80)
        await self.send(connection.handshake())
        whole_seq, whole = send_data(connection, 0, b"xx attack yy")
        split_first = send_data(connection, 0, b"zz at")[1]
        split_seq, split_second = send_data(connection, 0, b"tack zz")
        traffic = [whole, split_first, split_second]
        again = resend(connection, 0, b"xx attack yy", whole_seq)
        second_again = resend(connection, 0, b"tack zz", split_seq)
        await self.send(traffic + [again, second_again])
        for original, resent in ((whole, again), (split_second, second_again)):
            expected = [alert.fields() for alert in self.outcome_of(original[0]).alerts]
            found = [alert.fields() for alert in self.expect(resent, "forward").alerts]
            if not expected or found != expected:
                raise TestFailure(f"model alerts {found}, the original gave {expected}")
        await self.send([(connection.ack(1), 1)] + connection.close())


# OVERLAP PAST N

@pyuvm.test()
class OverlapPastNTest(RetransTest):
    class_host = 0

    async def body(self):
        connection = Connection("10.30.5.1", "10.30.5.2", 42005, 80)
        await self.send(connection.handshake())
        first_seq, first = send_data(connection, 0, b"first part ")
        second_seq, second = send_data(connection, 0, b"second part")
        longer = resend(connection, 0, b"second part and new bytes", second_seq)
        both_longer = resend(connection, 0, b"first part second part+", first_seq)
        await self.send([first, second, longer, both_longer])
        self.expect(longer, "drop", frames.RSN_OVERLAP)
        self.expect(both_longer, "drop", frames.RSN_OVERLAP)
        self.expect_overlaps(2)

        # the same sent to the host, with nothing in flight while the policy changes
        await self.drain()
        self.bench.model.config.class_host = 1 << frames.RSN_OVERLAP
        await self.bench.write(regs.CLASS_HOST, 1 << frames.RSN_OVERLAP)
        hosted = resend(connection, 0, b"second part, hosted", second_seq)
        await self.send([hosted, (connection.ack(1), 1)] + connection.close())
        self.expect(hosted, "host", frames.RSN_OVERLAP)


# RANDOM RESENDS

@pyuvm.test()
class RandomRetransTest(RetransTest):
    """Partial ACKs free record slots out of order; resends of random ranges, some altered."""

    seed = 41

    async def body(self):
        rng = random.Random(self.seed)
        connections = [Connection(f"10.31.{index}.1", f"10.31.{index}.2", 42100 + index, 80,
                                  rng=rng) for index in range(4)]
        await self.send([entry for connection in connections for entry in connection.handshake()])
        history = {(index, end): [] for index in range(4) for end in (0, 1)}
        acked = {key: 0 for key in history}
        acked_seq = {(index, end): connections[index].seq[end] for index, end in history}
        resent = []
        for _ in range(6):
            traffic = []
            for _ in range(50):
                index, end = rng.randrange(4), rng.randrange(2)
                connection, sent = connections[index], history[index, end]
                choice = rng.random()
                waiting = len(sent) - acked[index, end]
                if not waiting or (choice < 0.4 and waiting < 6):
                    size = rng.randrange(1, 300)
                    payload = bytes(rng.choice(b"atck GET/ad xyz") for _ in range(size))
                    seq, entry = send_data(connection, end, payload,
                                           ack=acked_seq[index, 1 - end])
                    sent.append((seq, payload))
                    traffic.append(entry)
                elif choice < 0.6:
                    acked[index, end] += min(waiting, rng.randint(1, 2))
                    seq, payload = sent[acked[index, end] - 1]
                    acked_seq[index, end] = (seq + len(payload)) & MASK32
                    traffic.append((connection.ack(1 - end, ack=acked_seq[index, end]),
                                    connection.port_of(1 - end)))
                else:
                    first = rng.randrange(acked[index, end], min(len(sent), acked[index, end] + 5))
                    last = rng.randrange(first, min(len(sent), first + 4))
                    payload = bytearray(b"".join(piece for _, piece in sent[first:last + 1]))
                    variant = rng.random()
                    if variant < 0.15:
                        payload[rng.randrange(len(payload))] ^= 0x01
                    elif variant < 0.25:
                        payload += b"past"
                    entry = resend(connection, end, bytes(payload), sent[first][0],
                                   ack=acked_seq[index, 1 - end])
                    resent.append(entry)
                    traffic.append(entry)
            await self.send(traffic)

        outcomes = [self.outcome_of(entry[0]) for entry in resent]
        verified = [outcome for outcome in outcomes if outcome.action == "forward"]
        refused = [outcome for outcome in outcomes if outcome.reason == frames.RSN_OVERLAP]
        shuffled = [outcome for outcome in verified
                    if outcome.covered.slots != sorted(outcome.covered.slots)]
        self.logger.info(f"{len(resent)} resends: {len(verified)} verified, "
                         f"{len(refused)} OVERLAP, {len(shuffled)} over slots out of index order")
        if len(verified) < 20 or len(refused) < 20 or not shuffled:
            raise TestFailure("random resends do not reach every class")
        await self.send([entry for connection in connections for entry in connection.close()])


# RECORDS OF AN OLDER IMAGE

@pyuvm.test()
class ImageReloadRetransTest(RetransTest):
    """Records written before an image load rescan from the start state as a flagged restart."""

    async def body(self):
        connection = Connection("10.30.6.1", "10.30.6.2", 42006, 80)
        await self.send(connection.handshake())
        start_first, first = send_data(connection, 0, b"xxatt")
        start_second, second = send_data(connection, 0, b"zzzz")
        await self.send([first, second])
        await self.drain()
        await self.bench.load_image("rules_wide.txt")

        # the next in-order segment restarts the direction and clears the old records' bits
        third = send_data(connection, 0, b"ack after the load")[1]
        second_again = resend(connection, 0, b"zzzz", start_second)
        all_again = resend(connection, 0, b"xxattzzzzack after the load", start_first)
        await self.send([third, second_again, all_again])
        for entry in (second_again, all_again):
            outcome = self.expect(entry, "forward", kind="retrans")
            if [alert.kind for alert in outcome.alerts] != [2]:
                raise TestFailure(f"model alerts {outcome.alerts}, expected one restart alert")
        await self.send([(connection.ack(1), 1)] + connection.close())


# LONG FLIGHT

@pyuvm.test()
class LongFlightTest(RetransTest):
    """146,000 bytes in flight with the first segment lost: its record lasts until it is acked."""

    watchdog_cycles = 800000

    async def body(self):
        connection = Connection("10.30.8.1", "10.30.8.2", 42008, 80)

        # the SYN-ACK's window is unscaled, so the server's first ACK opens the scaled one
        await self.send(connection.handshake() + [(connection.ack(1), 1)])
        segments = [text_bytes(1460, f"segment {index:03d} ".encode()) for index in range(100)]
        starts, sent = [], []

        # ten at a time, so the per-flow cell cap and the buffer are never reached
        for batch in range(0, 100, 10):
            traffic = []
            for payload in segments[batch:batch + 10]:
                seq, entry = send_data(connection, 0, payload)
                starts.append(seq)
                traffic.append(entry)
            sent += traffic
            await self.send(traffic)
            await self.drain()
        refused = [entry for entry in sent if self.outcome_of(entry[0]).action != "forward"]
        if refused:
            raise TestFailure(f"model refuses {len(refused)} of the 100 segments")
        duplicates = [(connection.ack(1, ack=starts[0]), 1) for _ in range(3)]
        first = resend(connection, 0, segments[0], starts[0])
        await self.send(duplicates + [first])
        self.expect(first, "forward", kind="retrans")
        await self.send([(connection.ack(1), 1)] + connection.close())
