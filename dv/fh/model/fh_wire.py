import struct

HDR_BYTES = 18
MAX_PKT_BYTES = 1472
MIN_BODY = 6

ADD, MODIFY, DELETE, EXECUTE, CLEAR = 0x41, 0x55, 0x44, 0x45, 0x43
SYSTEM, TRADE, STATUS = 0x53, 0x50, 0x48
SKIPPED_TYPES = (SYSTEM, TRADE, STATUS)

BODY_BYTES = {ADD: 22, MODIFY: 21, DELETE: 13, EXECUTE: 17, CLEAR: 6}
EVENT_TYPE = {ADD: 0, MODIFY: 1, DELETE: 2, EXECUTE: 3, CLEAR: 4}


# MESSAGES
# Each returns the message with its 2-byte length field. extra bytes are
# appended to the body after the layout.

def message(body):
    return struct.pack('>H', len(body)) + body


def add(instrument, order_id, side, price, quantity, extra=b''):
    return message(struct.pack('>BIQBII', ADD, instrument, order_id, side, price, quantity) + extra)


def modify(instrument, order_id, price, quantity, extra=b''):
    return message(struct.pack('>BIQII', MODIFY, instrument, order_id, price, quantity) + extra)


def delete(instrument, order_id, extra=b''):
    return message(struct.pack('>BIQ', DELETE, instrument, order_id) + extra)


def execute(instrument, order_id, quantity, extra=b''):
    return message(struct.pack('>BIQI', EXECUTE, instrument, order_id, quantity) + extra)


def clear(instrument, reserved=0, extra=b''):
    return message(struct.pack('>BIB', CLEAR, instrument, reserved) + extra)


def other(msg_type, body_bytes, fill=0x5A):
    return message(bytes([msg_type]) + bytes([fill]) * (body_bytes - 1))


# PACKETS

def packet(session, seq, messages, count=None):
    if count is None:
        count = len(messages)
    return struct.pack('>QQH', session, seq, count) + b''.join(messages)


def heartbeat(session, seq):
    return packet(session, seq, [])


def words(length):
    return (length + 7) // 8


def header(payload):
    session, seq, count = struct.unpack('>QQH', payload[:HDR_BYTES])
    return session, seq, count
