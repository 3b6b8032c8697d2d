"""ACL match and priority model, with the word layouts of the ACL tables"""

from dataclasses import dataclass

KEY_BITS = 320
SLOTS = 4
SLOT_BITS = 670
BUCKET_WORD_BITS = SLOTS * SLOT_BITS
RULE_WORD_BITS = 63
ACTION_BITS = 46
KEY_MASK = (1 << KEY_BITS) - 1

CRC32 = 0x04C11DB7
CRC32C = 0x1EDC6F41
POLYNOMIALS = (CRC32, CRC32C)

TABLE_RULE = 23
TABLE_BUCKET0 = 24
TABLE_OVERFLOW = 42

PERMIT, DENY, REDIRECT, TRAP = 0, 1, 2, 3


def crc(value, width, poly):
    """CRC most significant bit first, initial value all ones, no reflection, no final XOR"""
    state = 0xFFFFFFFF
    for index in reversed(range(width)):
        feedback = (state >> 31 & 1) ^ (value >> index & 1)
        state = (state << 1) & 0xFFFFFFFF
        if feedback:
            state ^= poly
    return state


def home_bucket(table, key, pattern, buckets):
    """Bucket of a key in table 0 (CRC-32) or table 1 (CRC-32C) of a group"""
    return crc(key & pattern, KEY_BITS, POLYNOMIALS[table]) & (buckets - 1)


@dataclass(frozen=True)
class Action:
    action: int = PERMIT
    redirect: int = 0
    policer: int = 0
    policer_valid: int = 0
    counter: int = 0
    counter_valid: int = 0

    def pack(self):
        return (
            self.action
            | self.redirect << 2
            | self.policer << 18
            | self.policer_valid << 30
            | self.counter << 31
            | self.counter_valid << 45
        )

    @classmethod
    def unpack(cls, bits):
        return cls(
            action=bits & 3,
            redirect=bits >> 2 & 0xFFFF,
            policer=bits >> 18 & 0xFFF,
            policer_valid=bits >> 30 & 1,
            counter=bits >> 31 & 0x3FFF,
            counter_valid=bits >> 45 & 1,
        )


@dataclass(frozen=True)
class Rule:
    rule_id: int
    prio: int
    mask: int
    value: int

    def matches(self, key):
        return key & self.mask == self.value


def slot_word(rule):
    """One slot of a bucket word or one overflow entry, empty for None"""
    if rule is None:
        return 0
    return (
        rule.value
        | rule.mask << 320
        | rule.prio << 640
        | rule.rule_id << 656
        | 1 << 669
    )


def bucket_word(slots):
    word = 0
    for index, rule in enumerate(slots):
        word |= slot_word(rule) << (SLOT_BITS * index)
    return word


def rule_word(action, location=0, valid=1):
    return action.pack() | location << 46 | valid << 62


@dataclass(frozen=True)
class Outcome:
    hit: int
    rule_id: int
    action: Action


def resolve(rules, actions, key, default_action):
    """Linear scan: the matching rule of lowest priority, then lowest rule ID, wins"""
    best = None
    for rule in rules:
        if rule.matches(key) and (best is None or (rule.prio, rule.rule_id) < (best.prio, best.rule_id)):
            best = rule
    if best is None:
        return Outcome(0, 0, default_action)
    return Outcome(1, best.rule_id, actions[best.rule_id])
