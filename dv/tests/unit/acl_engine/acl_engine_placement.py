"""Reference of ACL rule placement, statuses and use counts, written from the specification"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "cuckoo"))

import apl_model as model  # noqa: E402
from cuckoo_model import SLOTS, CuckooTables, execute, plan  # noqa: E402

BUCKETS = {"small": 8, "scale16": 32, "default": 512}
KEY_BITS = 320
SLOT_BITS = 670
RULE_ID_LOW = 656
PRIORITY_LOW = 640


def pack_slot(rule):
    """ACL slot word: value, mask, priority, rule_id, valid from bit 0 up"""
    if rule is None:
        return 0
    return (
        (rule.value & rule.mask)
        | rule.mask << KEY_BITS
        | rule.priority << PRIORITY_LOW
        | rule.rule_id << RULE_ID_LOW
        | 1 << (SLOT_BITS - 1)
    )


def slot_fields(word):
    return {"valid": word >> (SLOT_BITS - 1) & 1, "rule_id": word >> RULE_ID_LOW & 0x1FFF}


def pack_action(action):
    return (
        action.action
        | action.redirect << 2
        | action.policer << 18
        | action.policer_valid << 30
        | action.counter << 31
        | action.counter_valid << 45
    )


def pack_location(location):
    if location[0] == "overflow":
        return location[1] | 1 << 15
    _, group, table, bucket, slot = location
    return slot | bucket << 2 | table << 11 | group << 12


def pack_rule_word(valid, location, action):
    return pack_action(action) | pack_location(location) << 46 | valid << 62


class AclPlacement:
    """Tables as the engine must leave them after each completed command"""

    def __init__(self, build):
        self.build = model.BUILDS[build]
        self.buckets = BUCKETS[build]
        self.groups = self.build.acl_groups
        self.patterns = [0] * self.groups
        self.tables = [CuckooTables(self.buckets) for _ in range(self.groups)]
        self.overflow = [None] * self.build.acl_overflow
        self.rules = {}
        self.locations = {}
        self.actions = {}
        self.present = set()
        self.pending = set()
        self.counts = [0] * self.groups
        self.broken = set()
        self.broken_entries = set()

    # Hashes
    def homes(self, group, rule):
        pattern = self.patterns[group]
        return (
            model.acl_bucket(0, rule.value & rule.mask, pattern, self.buckets),
            model.acl_bucket(1, rule.value & rule.mask, pattern, self.buckets),
        )

    def eligible(self, rule):
        return [g for g in range(self.groups) if rule.mask & self.patterns[g] == self.patterns[g]]

    def _relocate(self, group):
        for table in (0, 1):
            for bucket in range(self.buckets):
                for slot, item in enumerate(self.tables[group].slots[table][bucket]):
                    if item is not None:
                        self.locations[item] = ("group", group, table, bucket, slot)

    def _view(self, group):
        """Cuckoo tables of a group with bucket reads that fail where words are broken"""
        tables = self.tables[group]
        tables.broken = {(t, b) for (g, t, b) in self.broken if g == group}
        return tables

    # Commands
    def insert(self, rule):
        """Status of an insert, applied when OK; "wait" while its rule ID is pending"""
        if rule.rule_id >= self.build.acl_rules:
            return model.STATUS_BAD_COMMAND
        if rule.rule_id in self.pending:
            return "wait"
        if rule.rule_id in self.present:
            return model.STATUS_EXISTS
        stored = model.Rule(rule.rule_id, rule.priority, rule.value & rule.mask, rule.mask, rule.action)
        groups = self.eligible(stored)
        self.last_moves = None
        self.last_positions = None
        self.chain_ends = []
        for chain in (False, True):
            for group in groups:
                homes = self.homes(group, stored)
                outcome = plan(self._view(group), homes[0], homes[1], chain, self.chain_ends)
                if outcome[0] == "error":
                    return model.STATUS_ECC_ERROR
                if outcome[0] == "found":
                    self.last_moves = outcome[1]
                    self.last_positions = [(group, *position) for position in outcome[2]]
                    execute(self.tables[group], stored.rule_id, homes, outcome[2])
                    self._relocate(group)
                    self.counts[group] += 1
                    return self._added(stored)
        for index, entry in enumerate(self.overflow):
            if entry is None:
                self.overflow[index] = stored.rule_id
                self.locations[stored.rule_id] = ("overflow", index)
                return self._added(stored)
        return model.STATUS_TABLE_FULL

    def insert_interrupted(self, rule, moves_written):
        """An insert that meets an uncorrectable word after the given number of moves

        The written moves stand, the old slot of the last rule moved is emptied and the new rule
        is placed nowhere. Broken words must be marked before the call.
        """
        stored = model.Rule(rule.rule_id, rule.priority, rule.value & rule.mask, rule.mask, rule.action)
        group = self.eligible(stored)[0]
        homes = self.homes(group, stored)
        tables = self.tables[group]
        tables.broken = set()
        outcome = plan(tables, homes[0], homes[1], True)
        assert outcome[0] == "found" and 0 < moves_written <= outcome[1], outcome
        positions = outcome[2]
        moves = outcome[1]

        # Apply the moves from the free end, then empty the slot the last one left
        for index in range(moves, moves - moves_written, -1):
            source, target = positions[index - 1], positions[index]
            tables.slots[target[0]][target[1]][target[2]] = tables.slots[source[0]][source[1]][source[2]]
        left = positions[moves - moves_written]
        tables.slots[left[0]][left[1]][left[2]] = None
        self._relocate(group)
        return model.STATUS_ECC_ERROR

    def _added(self, rule):
        self.rules[rule.rule_id] = rule
        self.actions[rule.rule_id] = rule.action
        self.present.add(rule.rule_id)
        return model.STATUS_OK

    def delete(self, rule_id):
        if rule_id >= self.build.acl_rules:
            return model.STATUS_BAD_COMMAND
        if rule_id in self.pending or rule_id not in self.present:
            return model.STATUS_NOT_FOUND
        if rule_id in self.broken_entries:
            return model.STATUS_ECC_ERROR
        location = self.locations[rule_id]
        if location[0] == "overflow":
            if self.overflow[location[1]] == rule_id:
                self.overflow[location[1]] = None
        else:
            _, group, table, bucket, slot = location
            slots = self.tables[group].slots[table][bucket]
            if (group, table, bucket) in self.broken:
                return model.STATUS_ECC_ERROR
            if slots[slot] == rule_id:
                slots[slot] = None
            self.counts[group] -= 1
        self.present.discard(rule_id)
        self.rules.pop(rule_id)
        self.pending.add(rule_id)
        return model.STATUS_OK

    def release(self, rule_id):
        self.pending.discard(rule_id)

    def pattern(self, group, value):
        if group >= self.groups:
            return model.STATUS_BAD_COMMAND
        if self.counts[group]:
            return model.STATUS_GROUP_NOT_EMPTY
        self.patterns[group] = value
        return model.STATUS_OK

    def clear_bucket(self, group, table, bucket):
        """An audit write of zero over a whole bucket word"""
        self.tables[group].slots[table][bucket] = [None] * SLOTS
        self.broken.discard((group, table, bucket))

    # Expected words
    def bucket_word(self, group, table, bucket):
        word = 0
        for slot, item in enumerate(self.tables[group].slots[table][bucket]):
            if item is not None:
                word |= pack_slot(self.rules[item]) << (SLOT_BITS * slot)
        return word

    def overflow_word(self, index):
        item = self.overflow[index]
        return pack_slot(self.rules[item]) if item is not None else 0

    def rules_used(self):
        return len(self.present) + len(self.pending)

    def overflow_used(self):
        return sum(entry is not None for entry in self.overflow)
