import re
from dataclasses import dataclass, field

STATES = 4096
CLASSES = 32
RULES = 1024
MATCH_COUNT_MAX = 31

ACTIONS = {"alert": 0, "drop": 1, "block": 2, "reset": 3}
ACTION_NAMES = {value: name for name, value in ACTIONS.items()}

IMG_MAGIC = 0x4E445046
IMG_HDR_BEATS = 1
IMG_CMAP_BEATS = 4
IMG_ACCEPT_BEATS = 128
IMG_MLIST_BEATS = 32
IMG_ROW_BASE = IMG_HDR_BEATS + IMG_CMAP_BEATS + IMG_ACCEPT_BEATS + IMG_MLIST_BEATS
BEAT = 64

ANY = frozenset(range(256))
DIGIT = frozenset(range(0x30, 0x3A))
WORD = frozenset(list(range(0x30, 0x3A)) + list(range(0x41, 0x5B)) + list(range(0x61, 0x7B)) + [0x5F])
SPACE = frozenset(b" \t\n\r\f\v")
CLASS_ESCAPES = {"d": DIGIT, "w": WORD, "s": SPACE,
                 "D": ANY - DIGIT, "W": ANY - WORD, "S": ANY - SPACE}
CHAR_ESCAPES = {"n": 0x0A, "t": 0x09, "r": 0x0D, "f": 0x0C, "v": 0x0B, "0": 0x00}


@dataclass
class Rule:
    rule_id: int
    action: int
    pattern: str


# REGEX SYNTAX TREE
# Nodes are tuples: ("set", frozenset), ("cat", [nodes]), ("alt", [nodes]),
# ("star", node), ("plus", node), ("opt", node).

class RegexError(ValueError):
    pass


class _Parser:
    def __init__(self, text):
        self.text = text
        self.pos = 0

    def peek(self):
        return self.text[self.pos] if self.pos < len(self.text) else None

    def take(self):
        char = self.peek()
        if char is None:
            raise RegexError(f"unexpected end of {self.text!r}")
        self.pos += 1
        return char

    def parse(self):
        node = self.alternation()
        if self.peek() is not None:
            raise RegexError(f"unexpected {self.peek()!r} at {self.pos} in {self.text!r}")
        return node

    def alternation(self):
        branches = [self.concatenation()]
        while self.peek() == "|":
            self.take()
            branches.append(self.concatenation())
        return branches[0] if len(branches) == 1 else ("alt", branches)

    def concatenation(self):
        items = []
        while self.peek() not in (None, "|", ")"):
            items.append(self.repetition())
        return ("cat", items)

    def repetition(self):
        node = self.atom()
        while self.peek() in ("*", "+", "?", "{"):
            char = self.take()
            if char == "*":
                node = ("star", node)
            elif char == "+":
                node = ("plus", node)
            elif char == "?":
                node = ("opt", node)
            else:
                node = self.counted(node)
        return node

    def counted(self, node):
        end = self.text.index("}", self.pos)
        body = self.text[self.pos:end]
        self.pos = end + 1
        low, _, high = body.partition(",")
        low = int(low)
        high = low if "," not in body else int(high)
        items = [node] * low + [("opt", node)] * (high - low)
        return ("cat", items)

    def escape(self):
        char = self.take()
        if char == "x":
            digits = self.take() + self.take()
            return frozenset([int(digits, 16)])
        if char in CLASS_ESCAPES:
            return CLASS_ESCAPES[char]
        if char in CHAR_ESCAPES:
            return frozenset([CHAR_ESCAPES[char]])
        return frozenset([ord(char)])

    def atom(self):
        char = self.take()
        if char == "(":
            if self.text.startswith("?:", self.pos):
                self.pos += 2
            node = self.alternation()
            if self.take() != ")":
                raise RegexError(f"missing ) in {self.text!r}")
            return node
        if char == "[":
            return ("set", self.bracket())
        if char == ".":
            return ("set", ANY)
        if char == "\\":
            return ("set", self.escape())
        if char in "*+?)":
            raise RegexError(f"misplaced {char!r} in {self.text!r}")
        return ("set", frozenset([ord(char)]))

    def bracket(self):
        negate = False
        if self.peek() == "^":
            self.take()
            negate = True
        members = set()
        first = True
        while True:
            char = self.take()
            if char == "]" and not first:
                break
            first = False
            if char == "\\":
                low = self.escape()
                if len(low) > 1:
                    members |= low
                    continue
                low = next(iter(low))
            else:
                low = ord(char)
            if self.peek() == "-" and self.text[self.pos + 1:self.pos + 2] not in ("]", ""):
                self.take()
                high = self.take()
                high = next(iter(self.escape())) if high == "\\" else ord(high)
                members.update(range(low, high + 1))
            else:
                members.add(low)
        return frozenset(ANY - members if negate else members)


def parse_regex(text):
    return _Parser(text).parse()


def reverse_tree(node):
    kind = node[0]
    if kind == "set":
        return node
    if kind == "cat":
        return ("cat", [reverse_tree(item) for item in reversed(node[1])])
    if kind == "alt":
        return ("alt", [reverse_tree(item) for item in node[1]])
    return (kind, reverse_tree(node[1]))


def _set_text(members):
    if members == ANY:
        return "[\\x00-\\xff]"
    parts = []
    values = sorted(members)
    start = previous = values[0]
    for value in values[1:] + [None]:
        if value is not None and value == previous + 1:
            previous = value
            continue
        parts.append(f"\\x{start:02x}" if start == previous else f"\\x{start:02x}-\\x{previous:02x}")
        if value is not None:
            start = previous = value
    return "[" + "".join(parts) + "]"


def tree_to_python(node):
    """Print a tree in Python re syntax, for cross-checks against re."""
    kind = node[0]
    if kind == "set":
        return _set_text(node[1])
    if kind == "cat":
        return "(?:" + "".join(tree_to_python(item) for item in node[1]) + ")"
    if kind == "alt":
        return "(?:" + "|".join(tree_to_python(item) for item in node[1]) + ")"
    suffix = {"star": "*", "plus": "+", "opt": "?"}[kind]
    return "(?:" + tree_to_python(node[1]) + ")" + suffix


def _nullable(node):
    kind = node[0]
    if kind == "set":
        return False
    if kind == "cat":
        return all(_nullable(item) for item in node[1])
    if kind == "alt":
        return any(_nullable(item) for item in node[1])
    if kind == "plus":
        return _nullable(node[1])
    return True


# THOMPSON NFA

class _Nfa:
    def __init__(self):
        self.eps = []
        self.edges = []     # state -> [(byte set, target)]
        self.accept = {}    # state -> rule index

    def new(self):
        self.eps.append([])
        self.edges.append([])
        return len(self.eps) - 1

    def build(self, node):
        start, end = self.new(), self.new()
        kind = node[0]
        if kind == "set":
            self.edges[start].append((node[1], end))
        elif kind == "cat":
            current = start
            for item in node[1]:
                item_start, item_end = self.build(item)
                self.eps[current].append(item_start)
                current = item_end
            self.eps[current].append(end)
        elif kind == "alt":
            for item in node[1]:
                item_start, item_end = self.build(item)
                self.eps[start].append(item_start)
                self.eps[item_end].append(end)
        else:
            inner_start, inner_end = self.build(node[1])
            self.eps[start].append(inner_start)
            self.eps[inner_end].append(end)
            if kind in ("star", "opt"):
                self.eps[start].append(end)
            if kind in ("star", "plus"):
                self.eps[inner_end].append(inner_start)
        return start, end

    def closure(self, states):
        stack = list(states)
        seen = set(states)
        while stack:
            state = stack.pop()
            for target in self.eps[state]:
                if target not in seen:
                    seen.add(target)
                    stack.append(target)
        return frozenset(seen)


# DFA AND IMAGE

@dataclass
class Dfa:
    rules: list
    byte_class: list                 # 256 entries
    n_classes: int
    next_state: list                 # [state][class]
    accept_rules: list               # [state] -> rule indices in list order
    start: int = 0
    mlist_first: list = field(default_factory=list)
    mlist: list = field(default_factory=list)   # (rule id, action)

    @property
    def n_states(self):
        return len(self.next_state)

    def accepting(self, state):
        return bool(self.accept_rules[state])

    def step(self, state, byte):
        return self.next_state[state][self.byte_class[byte]]

    def scan(self, state, data):
        """Run data from state; return the end state and (offset, rule id, action) matches."""
        matches = []
        for offset, byte in enumerate(data):
            state = self.next_state[state][self.byte_class[byte]]
            for index in self.accept_rules[state]:
                rule = self.rules[index]
                matches.append((offset, rule.rule_id, rule.action))
        return state, matches

    # image beats, little-endian in each 64-byte beat as on the AXI data bus
    def image(self):
        beats = []
        header = IMG_MAGIC | (self.n_states << 32) | (self.n_classes << 48)
        header |= len(self.rules) << 56 | self.start << 72
        beats.append(header)
        cmap = bytes(self.byte_class)
        for index in range(IMG_CMAP_BEATS):
            beats.append(int.from_bytes(cmap[64 * index:64 * index + 64], "little"))
        accept = [0] * STATES
        for state in range(self.n_states):
            count = len(self.accept_rules[state])
            if count:
                accept[state] = self.mlist_first[state] | count << 10
        beats += _pack16(accept, IMG_ACCEPT_BEATS)
        mlist = [rule_id | action << 10 for rule_id, action in self.mlist]
        mlist += [0] * (RULES - len(mlist))
        beats += _pack16(mlist, IMG_MLIST_BEATS)
        for state in range(self.n_states):
            row = 0
            for cls in range(CLASSES):
                target = self.next_state[state][cls] if cls < self.n_classes else self.start
                entry = target | (0x8000 if self.accepting(target) else 0)
                row |= entry << (16 * cls)
            beats.append(row)
        return b"".join(beat.to_bytes(BEAT, "little") for beat in beats)


def _pack16(values, n_beats):
    beats = []
    for beat in range(n_beats):
        word = 0
        for slot in range(32):
            word |= (values[32 * beat + slot] & 0xFFFF) << (16 * slot)
        beats.append(word)
    return beats


def build_dfa(rules, max_states=STATES):
    nfa = _Nfa()
    root = nfa.new()
    trees = []
    for index, rule in enumerate(rules):
        tree = parse_regex(rule.pattern)
        if _nullable(tree):
            raise RegexError(f"rule {rule.rule_id} matches the empty string")
        trees.append(tree)
        start, end = nfa.build(tree)
        nfa.eps[root].append(start)
        nfa.accept[end] = index

    # alphabet reduction by membership signature
    sets = sorted({members for edges in nfa.edges for members, _ in edges}, key=sorted)
    signature = {}
    byte_class = []
    for byte in range(256):
        key = tuple(byte in members for members in sets)
        byte_class.append(signature.setdefault(key, len(signature)))
    n_classes = len(signature)
    if n_classes > CLASSES:
        raise RegexError(f"{n_classes} byte classes, at most {CLASSES}")
    class_bytes = [None] * n_classes
    for byte, cls in enumerate(byte_class):
        if class_bytes[cls] is None:
            class_bytes[cls] = byte

    # subset construction; the root closure joins every state (unanchored)
    root_closure = nfa.closure([root])
    index_of = {root_closure: 0}
    subsets = [root_closure]
    table = []
    pending = 0
    while pending < len(subsets):
        subset = subsets[pending]
        pending += 1
        row = []
        for cls in range(n_classes):
            byte = class_bytes[cls]
            targets = [target for state in subset for members, target in nfa.edges[state]
                       if byte in members]
            target_set = nfa.closure(targets) | root_closure
            if target_set not in index_of:
                index_of[target_set] = len(subsets)
                subsets.append(target_set)
                if len(subsets) > 16 * max_states:
                    raise RegexError("subset construction past its limit")
            row.append(index_of[target_set])
        table.append(row)
    labels = [tuple(sorted(nfa.accept[state] for state in subset if state in nfa.accept))
              for subset in subsets]

    table, labels = _minimize(table, labels)
    if len(table) > max_states:
        raise RegexError(f"{len(table)} states, at most {max_states}")

    dfa = Dfa(rules=list(rules), byte_class=byte_class, n_classes=n_classes,
              next_state=table, accept_rules=[list(label) for label in labels])
    _build_match_list(dfa)
    return dfa


def _minimize(table, labels):
    block_of = {}
    partition = [block_of.setdefault(label, len(block_of)) for label in labels]
    while True:
        signature = {}
        refined = []
        for state, row in enumerate(table):
            key = (partition[state],) + tuple(partition[target] for target in row)
            refined.append(signature.setdefault(key, len(signature)))
        if len(signature) == len(set(partition)):
            break
        partition = refined
    # renumber so the start state stays 0
    order = {}
    for state in range(len(table)):
        order.setdefault(partition[state], len(order))
    new_table = [None] * len(order)
    new_labels = [None] * len(order)
    for state, row in enumerate(table):
        block = order[partition[state]]
        if new_table[block] is None:
            new_table[block] = [order[partition[target]] for target in row]
            new_labels[block] = labels[state]
    return new_table, new_labels


def _build_match_list(dfa):
    first_of = {}
    dfa.mlist = []
    dfa.mlist_first = [0] * dfa.n_states
    for state, indices in enumerate(dfa.accept_rules):
        if not indices:
            continue
        key = tuple(indices)
        if len(key) > MATCH_COUNT_MAX:
            raise RegexError(f"state {state} accepts {len(key)} rules")
        if key not in first_of:
            first_of[key] = len(dfa.mlist)
            dfa.mlist += [(dfa.rules[index].rule_id, dfa.rules[index].action) for index in key]
        dfa.mlist_first[state] = first_of[key]
    if len(dfa.mlist) > RULES:
        raise RegexError(f"match list of {len(dfa.mlist)} entries, at most {RULES}")


# IMAGE READ-BACK

def read_image(blob):
    """Decode an image as the loader sees it; returns a Dfa that scans with its tables."""
    beats = [int.from_bytes(blob[BEAT * index:BEAT * index + BEAT], "little")
             for index in range(len(blob) // BEAT)]
    header = beats[0]
    if header & 0xFFFFFFFF != IMG_MAGIC:
        raise ValueError("bad image magic")
    n_states = header >> 32 & 0xFFFF
    n_classes = header >> 48 & 0xFF
    n_rules = header >> 56 & 0xFFFF
    start = header >> 72 & 0xFFF
    cmap = b"".join(beat.to_bytes(BEAT, "little") for beat in beats[1:1 + IMG_CMAP_BEATS])
    byte_class = [value & 0x1F for value in cmap]

    def entries(base, count):
        values = []
        for beat in beats[base:base + count]:
            values += [beat >> (16 * slot) & 0xFFFF for slot in range(32)]
        return values

    accept = entries(IMG_HDR_BEATS + IMG_CMAP_BEATS, IMG_ACCEPT_BEATS)
    mlist = entries(IMG_HDR_BEATS + IMG_CMAP_BEATS + IMG_ACCEPT_BEATS, IMG_MLIST_BEATS)
    table = []
    for state in range(n_states):
        row = beats[IMG_ROW_BASE + state]
        table.append([row >> (16 * cls) & 0xFFF for cls in range(CLASSES)])

    rules = []
    rule_index = {}
    accept_rules = []
    for state in range(n_states):
        first, count = accept[state] & 0x3FF, accept[state] >> 10 & 0x1F
        indices = []
        for entry in mlist[first:first + count]:
            key = (entry & 0x3FF, entry >> 10 & 3)
            if key not in rule_index:
                rule_index[key] = len(rules)
                rules.append(Rule(key[0], key[1], ""))
            indices.append(rule_index[key])
        accept_rules.append(indices)
    dfa = Dfa(rules=rules, byte_class=byte_class, n_classes=n_classes,
              next_state=table, accept_rules=accept_rules, start=start)
    dfa.n_rules_header = n_rules
    return dfa


# RULE FILES

def load_rules(path):
    """Rule file lines: rule id, action name, pattern; # starts a comment line."""
    rules = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            rule_id, action, pattern = line.split(None, 2)
            rules.append(Rule(int(rule_id), ACTIONS[action], pattern))
    return rules


# CROSS-CHECK WITH PYTHON re

class ReferenceMatcher:
    """All (end offset, rule id) pairs of a stream, found with Python's re.

    A match ending at offset e exists when the reversed pattern matches the
    reversed stream at its start position len - 1 - e.
    """

    def __init__(self, rules):
        self.rules = list(rules)
        self.reversed = [re.compile(tree_to_python(reverse_tree(parse_regex(rule.pattern))).encode(),
                                    re.DOTALL) for rule in self.rules]

    def matches(self, stream):
        backward = bytes(reversed(stream))
        found = []
        for end in range(len(stream)):
            position = len(stream) - 1 - end
            for rule, pattern in zip(self.rules, self.reversed):
                if pattern.match(backward, position):
                    found.append((end, rule.rule_id))
        return found


def forward_matches(dfa, stream, state=None):
    _, matches = dfa.scan(dfa.start if state is None else state, stream)
    return [(offset, rule_id) for offset, rule_id, _ in matches]
