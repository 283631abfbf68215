from dataclasses import dataclass

RECS = 4
LEN_W = 14
STATE_W = 12
GEN_W = 8
PORT_W = 3
TIME_W = 16
KEY_W = 288
TAG_KEY_W = 237
REST_KEY_W = KEY_W - TAG_KEY_W
RECORD_W = 1024
TAG_W = 256

FS_FREE, FS_SYN_ONLY, FS_ESTABLISHED, FS_CLOSED = range(4)

PT_STATE_LSB = 0
PT_GEN_LSB = STATE_W
PT_RESTART_BIT = STATE_W + GEN_W


class Packed:
    """A SystemVerilog packed struct: fields in declaration order, first field at the top.

    A field is (name, width) or (name, width, count) for a packed array whose
    element i sits at [i*width +: width], or (name, Packed) / (name, Packed, count).
    """

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        lsb = 0
        for spec in reversed(fields):
            field_name, kind = spec[0], spec[1]
            count = spec[2] if len(spec) > 2 else None
            width = kind.width if isinstance(kind, Packed) else kind
            total = width * (count or 1)
            self.fields.append((field_name, kind, width, count, lsb))
            lsb += total
        self.fields.reverse()
        self.width = lsb

    def offset(self, name):
        for field_name, _, width, count, lsb in self.fields:
            if field_name == name:
                return lsb, width * (count or 1)
        raise KeyError(name)

    def pack(self, values):
        word = 0
        for field_name, kind, width, count, lsb in self.fields:
            value = values.get(field_name, 0 if count is None else [0] * count)
            items = [value] if count is None else list(value)
            for index, item in enumerate(items):
                if isinstance(kind, Packed):
                    item = kind.pack(item) if isinstance(item, dict) else item
                if item >> width:
                    raise ValueError(f"{self.name}.{field_name} = {item:#x} does not fit {width} bits")
                word |= item << (lsb + index * width)
        return word

    def unpack(self, word):
        values = {}
        for field_name, kind, width, count, lsb in self.fields:
            items = []
            for index in range(count or 1):
                item = word >> (lsb + index * width) & ((1 << width) - 1)
                items.append(kind.unpack(item) if isinstance(kind, Packed) else item)
            values[field_name] = items[0] if count is None else items
        return values


# RECORD LAYOUTS

BUCKET_TAG = Packed("bucket_tag_t", [
    ("key", TAG_KEY_W), ("last_seen", TIME_W), ("rsvd", 1), ("state", 2)])

TCP_DIR = Packed("tcp_dir_t", [
    ("scan_reset", 1), ("fin_acked", 1), ("rec_len", LEN_W, RECS), ("rec_start", 32, RECS),
    ("port", PORT_W), ("fin_seen", 1), ("syn_seen", 1), ("ack_seen", 1), ("wscale_ok", 1),
    ("wscale", 4), ("wre", 32), ("nxt", 32)])

TCP_CTX = Packed("tcp_ctx_t", [("dir", TCP_DIR, 2)])

REC_SCAN = Packed("rec_scan_t", [("crc", 32), ("start_state", STATE_W), ("cur_gen", 1)])

SCAN_DIR = Packed("scan_dir_t", [("rec", REC_SCAN, RECS), ("point", 32), ("blocked", 1)])

SCAN_CTX = Packed("scan_ctx_t", [("dir", SCAN_DIR, 2)])

RECORD_USED_W = REST_KEY_W + TCP_CTX.width + SCAN_CTX.width

RECORD = Packed("record_t", [
    ("rsvd", RECORD_W - RECORD_USED_W), ("key_rest", REST_KEY_W), ("scan", SCAN_CTX),
    ("tcp", TCP_CTX)])

FLOW_KEY = Packed("flow_key_t", [("addr_lo", 128), ("addr_hi", 128), ("port_lo", 16), ("port_hi", 16)])


def make_point(state, gen, restarted=0):
    return state << PT_STATE_LSB | gen << PT_GEN_LSB | restarted << PT_RESTART_BIT


def point_fields(point):
    return point & 0xFFF, point >> PT_GEN_LSB & 0xFF, point >> PT_RESTART_BIT & 1


# DRAM PLACEMENT

@dataclass
class TableLayout:
    bucket_base: int
    record_base: int

    def bucket_address(self, bucket):
        return self.bucket_base + 128 * bucket

    def tag_address(self, bucket, way):
        return self.bucket_address(bucket) + 32 * way

    def record_address(self, flow_id):
        return self.record_base + 128 * flow_id


def key_value(key):
    """Canonical key (addr_lo, addr_hi, port_lo, port_hi) as the 288-bit number."""
    return FLOW_KEY.pack(dict(zip(("addr_lo", "addr_hi", "port_lo", "port_hi"), key)))


def pack_tag(key, state, last_seen=0):
    value = key_value(key)
    return BUCKET_TAG.pack({"key": value & ((1 << TAG_KEY_W) - 1), "last_seen": last_seen,
                            "state": state})


def unpack_tag(blob):
    tag = BUCKET_TAG.unpack(int.from_bytes(blob, "little"))
    return tag


def pack_record(record):
    return RECORD.pack(record).to_bytes(RECORD_W // 8, "little")


def unpack_record(blob):
    return RECORD.unpack(int.from_bytes(blob, "little"))


assert TCP_CTX.width == 2 * TCP_DIR.width
assert RECORD_USED_W <= RECORD_W
