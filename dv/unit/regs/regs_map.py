# =============================================================================
# regs_map.py : register map and layouts as the specification gives them
# =============================================================================

MAP_END = 0x1400

INT_FIELDS = {
    "CQ_STALL": (0, 1),
    "REC_DROP": (1, 1),
    "ACK_DROP": (2, 1),
    "NAK": (3, 1),
    "TIMEOUT": (4, 1),
    "QP_ERROR": (5, 1),
    "CMD_DONE": (6, 1),
}

# name: (offset, access, reset, fields as name -> (low bit, width), field prefix)
GLOBALS = {
    "ID": (0x0000, "RO", 0x4C595254, {}, None),
    "VERSION": (0x0004, "RO", 0x00010000, {"MINOR": (0, 16), "MAJOR": (16, 16)}, None),
    "CTRL": (0x0008, "RW", 0, {"ENABLE": (0, 1)}, None),
    "STATUS": (0x000C, "RO", 0, {"CQ_STALL": (0, 1), "QP_CMD_BUSY": (1, 1), "DB_FULL": (2, 1)}, None),
    "SRC_MAC_LO": (0x0010, "RW", 0, {"MAC": (0, 32)}, None),
    "SRC_MAC_HI": (0x0014, "RW", 0, {"MAC": (0, 16)}, None),
    "IP_TTL": (0x0018, "RW", 0x40, {"TTL": (0, 8)}, None),
    "TICK_PRESCALE": (0x001C, "RW", 589, {"CYCLES": (0, 16)}, None),
    "CREDIT_FREE": (0x0020, "RO", 4096, {"COUNT": (0, 13)}, None),
    "RSP_FREE": (0x0024, "RO", 64, {"COUNT": (0, 7)}, None),
    "INT_STATUS": (0x0028, "W1C", 0, INT_FIELDS, "INT"),
    "INT_ENABLE": (0x002C, "RW", 0, INT_FIELDS, "INT"),
    "DOORBELL": (0x0030, "WO", None, {"PI": (0, 16), "QP": (16, 10)}, None),
    "ACKREQ_INTERVAL": (0x0034, "RW", 0, {"LOG2": (0, 4)}, None),
    "QP_CMD": (0x0040, "WO", None, {"QP": (0, 10), "CMD": (16, 4), "STATE": (24, 3)}, None),
    "QP_CMD_STATUS": (0x0044, "RO", 0, {"BUSY": (0, 1)}, None),
}

COUNTERS = {
    "FRAMES": 0x0100,
    "QPC_ACCESS": 0x0104,
    "REC_DROP": 0x0108,
    "ACK_DROP_WINDOW": 0x010C,
    "ACK_DROP_STATE": 0x0110,
    "CMPL": 0x0114,
    "RETX": 0x0118,
    "TIMEOUT": 0x011C,
    "RNR_WAIT": 0x0120,
    "NAK_SEQ": 0x0124,
    "NAK_RNR": 0x0128,
    "NAK_REMOTE_ACCESS": 0x012C,
    "NAK_INVALID_REQ": 0x0130,
    "NAK_REMOTE_OP": 0x0134,
    "BYTES_LO": 0x0138,
    "BYTES_HI": 0x013C,
}

QP_DATA_BASE, QP_DATA_WORDS = 0x0080, 16
ERR_BASE, ERR_KINDS = 0x00C0, range(1, 7)
ERR_QP_FIELDS = {"QP": (0, 10), "OVERRUN": (30, 1), "VALID": (31, 1)}
ERR_PSN_FIELDS = {"PSN": (0, 24)}
NUM_CQ, CQ_BASE, CQ_STRIDE = 32, 0x1000, 32

# CQ register: (offset in the CQ window, access, reset, fields)
CQ_REGISTERS = {
    "BASE_LO": (0x00, "RW", 0, {"ADDR": (5, 27)}),
    "BASE_HI": (0x04, "RW", 0, {"ADDR": (0, 32)}),
    "LOG_SIZE": (0x08, "RW", 4, {"SIZE": (0, 5)}),
    "CI": (0x0C, "RW", 0, {"CI": (0, 16)}),
    "PI": (0x10, "RO", 0x10000, {"PI": (0, 16), "PHASE": (16, 1)}),
}

CMD_WRITE, CMD_READ, CMD_MODIFY = 1, 2, 3
QPS_RTS = 3
ACKREQ_RULE_BITS, ACKREQ_LOG2_MAX = 2, 12
STATUS_CODES = {
    "SUCCESS": 0,
    "LOCAL_ACCESS_ERROR": 1,
    "REMOTE_ACCESS_ERROR": 2,
    "REMOTE_INVALID_REQ": 3,
    "REMOTE_OP_ERROR": 4,
    "RETRY_EXCEEDED": 5,
    "RNR_RETRY_EXCEEDED": 6,
    "FLUSHED": 7,
}

# QP context fields: name -> (low bit, width)
QPC = {
    "state": (0, 3),
    "pmtu": (3, 3),
    "dest_qpn": (6, 24),
    "pkey": (30, 16),
    "dst_mac": (46, 48),
    "src_ip": (94, 32),
    "dst_ip": (126, 32),
    "udp_sport": (158, 16),
    "tos": (174, 8),
    "weight": (182, 4),
    "cqn": (186, 5),
    "ring_base": (191, 56),
    "ring_log_size": (247, 4),
    "timeout": (251, 5),
    "retry_cnt": (256, 3),
    "rnr_retry": (259, 3),
    "max_rd": (262, 5),
    "ip_csum_part": (267, 16),
    "horizon": (379, 24),
    "replay":  (403, 1),
    "sge_ofs": (404, 32),
    "sge_idx": (436, 4),
    "msg_ofs": (440, 32),
    "wqe_idx": (472, 16),
    "psn": (488, 24),
}

# host memory layouts: name -> (byte offset, size in bytes)
WQE = {
    "OPCODE": (0, 1),
    "FLAGS": (1, 1),
    "SLOT_COUNT": (2, 1),
    "SGE_COUNT": (3, 1),
    "LENGTH": (4, 4),
    "WR_ID": (8, 8),
    "REMOTE_ADDR": (16, 8),
    "RKEY": (24, 4),
}
SGE = {"ADDR": (0, 8), "LENGTH": (8, 4), "LKEY": (12, 4)}
CQE = {"WQE_IDX": (0, 2), "QPN": (2, 2), "OPCODE": (4, 1), "STATUS": (5, 1), "SYNDROME": (6, 1)}
REC = {
    "RTYPE": (0, 1),
    "SYNDROME": (1, 1),
    "QPN": (2, 2),
    "PSN": (4, 3),
    "MSN": (8, 3),
    "BTH_OPCODE": (12, 1),
    "ADDR": (16, 8),
    "LENGTH": (24, 4),
    "LKEY": (28, 4),
}


def mask_of(fields):
    mask = 0
    for low, width in fields.values():
        mask |= ((1 << width) - 1) << low
    return mask


def field(word, name):
    low, width = QPC[name]
    return (word >> low) & ((1 << width) - 1)


def with_field(word, name, value):
    low, width = QPC[name]
    mask = ((1 << width) - 1) << low
    return (word & ~mask) | ((value << low) & mask)


def csum_part(word):
    """Folded ones' complement sum, written from the IPv4 header rule."""
    src, dst = field(word, "src_ip"), field(word, "dst_ip")
    total = 0x4500 + field(word, "tos") + 0x4000 + 0x0011
    total += (src >> 16) + (src & 0xFFFF) + (dst >> 16) + (dst & 0xFFFF)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def ackreq_expected(value):
    """Stored AckReq interval and the PSN mask it selects."""
    stored = min(value & 0xF, ACKREQ_LOG2_MAX)
    bits = stored if stored else ACKREQ_RULE_BITS
    return stored, (1 << bits) - 1
