"""Values read back from the read-write registers, ID and the write-only registers in the
job-flow model."""

import pytest

from vy_model.jobflow import FlowModel
from vy_model.profiles import load
from vy_model.regmap import FIELDS, REG, reset_word, written_words

GAMMA = REG["REG_GAMMA"]
OLD, NEW = 0x0605, 0x0304
SETUP = dict(written_words([f"W {GAMMA:04x} {OLD:08x}"]), CTRL=0x501)


def write(addr, data, accepted, b=None):
    return dict(addr=addr, data=data, aw=accepted, w=accepted, bv=accepted + 2, b=b or accepted + 3)


def read(addr, accepted, data, r=None):
    return dict(addr=addr, ar=accepted, rv=accepted + 2, r=r or accepted + 3, data=data)


def judge(items, resets=(), registers=SETUP, cut=()):
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1"]
    body = [(cycle, f"X {cycle} 0") for cycle in resets]
    body += [(int(line.split()[1]), line) for line in cut]
    for item in items:
        if "ar" in item:
            body += [(item["ar"], f"AR {item['ar']} {item['addr']:04x}"), (item["rv"], f"RV {item['rv']}"),
                     (item["r"], f"RD {item['r']} {item['data']:08x} 0")]
        else:
            body += [(item["aw"], f"AW {item['aw']} {item['addr']:04x}"),
                     (item["w"], f"WD {item['w']} {item['data']:08x}"), (item["bv"], f"BV {item['bv']}"),
                     (item["b"], f"B {item['b']} 0")]
    lines += [line for _, line in sorted(body, key=lambda entry: entry[0])]
    lines.append(f"END {max(cycle for cycle, _ in body) + 100}")
    config = dict(name="unit", epoch=5, iter_max=[10, 10, 10], read_timeout=0, wait_limit=0,
                  slots={"0": "default"}, offsets={"1": [0, 0, 0], "2": [0] * 7}, jobs=[])
    if registers is not None:
        config["registers"] = registers
    model = FlowModel(config, {}, {"0": load("default")}, REG)
    model.load_trace(lines)
    model.run()
    return model


def failing(items, text, **kwargs):
    return any(text in e for e in judge(items, **kwargs).errors)


# A write and a read that meet

@pytest.mark.parametrize("read_after, seen", [(-1, OLD), (0, OLD), (1, NEW), (2, NEW)])
def test_read_sees_only_writes_accepted_in_an_earlier_cycle(read_after, seen):
    items = [write(GAMMA, NEW, 100), read(GAMMA, 100 + read_after, seen)]
    model = judge(items)
    assert model.errors == []
    assert model.register_reads == 1
    items[-1] = read(GAMMA, 100 + read_after, seen ^ OLD ^ NEW)
    assert failing(items, "GAMMA reads")


def test_order_of_the_responses_does_not_matter():
    # The write of the read's acceptance cycle gets its B long before the read's R, and
    # the write of the cycle before gets its B long after it
    assert judge([write(GAMMA, NEW, 100, b=104), read(GAMMA, 100, OLD, r=130)]).errors == []
    assert failing([write(GAMMA, NEW, 100, b=104), read(GAMMA, 100, NEW, r=130)], "expected 0x00000605")
    assert judge([write(GAMMA, NEW, 99, b=140), read(GAMMA, 100, NEW)]).errors == []
    assert failing([write(GAMMA, NEW, 99, b=140), read(GAMMA, 100, OLD)], "expected 0x00000304")


def test_last_of_several_writes_wins():
    items = [write(GAMMA, NEW, 100), write(GAMMA, 0x0102, 110), read(GAMMA, 111, 0x0102)]
    assert judge(items).errors == []
    assert failing(items[:2] + [read(GAMMA, 110, 0x0102)], "expected 0x00000304")


# Starting words, fields and reset

def test_setup_words_hold_until_the_first_write():
    assert judge([read(REG["REG_CTRL"], 100, 0x501), read(GAMMA, 101, OLD)]).errors == []
    assert failing([read(REG["REG_CTRL"], 100, 0x500)], "CTRL reads")
    assert failing([read(REG["REG_ITER_MAX"], 100, 0)], "expected 0x000a0a0a")


@pytest.mark.parametrize("name", sorted(FIELDS))
def test_bits_outside_the_fields_read_0(name):
    addr = REG[f"REG_{name}"]
    items = [write(addr, 0xFFFFFFFF, 100), read(addr, 101, FIELDS[name])]
    assert judge(items).errors == []
    if FIELDS[name] != 0xFFFFFFFF:
        assert failing(items[:1] + [read(addr, 101, 0xFFFFFFFF)], f"{name} reads")


def test_reset_restores_the_reset_values():
    limits = REG["REG_ITER_MAX"]
    items = [write(limits, 0x010203, 100), read(limits, 150, 0x010203), read(limits, 300, reset_word("ITER_MAX")),
             read(REG["REG_CTRL"], 301, 0)]
    assert judge(items, resets=[200]).errors == []
    assert failing(items[:2] + [read(limits, 300, 0x010203)], "ITER_MAX reads", resets=[200])
    assert failing(items[:2] + [read(REG["REG_CTRL"], 301, 0x501)], "CTRL reads", resets=[200])

    # A write after the reset counts again
    later = items + [write(limits, 0x040506, 310), read(limits, 311, 0x040506)]
    assert judge(later, resets=[200]).errors == []


def test_id_and_write_only_registers():
    items = [read(REG["REG_ID"], 100, REG["ID_VALUE"]), read(REG["REG_ABORT"], 110, 0),
             read(REG["REG_PROF_COMMIT"](3), 120, 0)]
    assert judge(items).register_reads == 3
    assert judge(items).errors == []
    assert failing([read(REG["REG_ID"], 100, 0)], "ID reads")
    assert failing([write(REG["REG_ABORT"], 0x100, 100), read(REG["REG_ABORT"], 110, 0x100)], "write-only 0x0024")
    assert failing([read(REG["REG_PROF_COMMIT"](3), 120, 1)], "write-only 0x0164")


def test_a_read_without_a_setup_word_fails():
    assert failing([read(GAMMA, 100, OLD)], "gives no setup word", registers=None)


def test_written_words_follow_a_register_script():
    words = written_words([f"W {GAMMA:04x} ffffffff", "WAIT 3", f"& AFTER 2 W {REG['REG_CTRL']:04x} 00000301"])
    assert words["GAMMA"] == FIELDS["GAMMA"]
    assert words["CTRL"] == 0x301
    assert words["ITER_MAX"] == reset_word("ITER_MAX")


def test_an_access_cut_off_by_a_reset_is_dropped():
    # The write accepted just before the reset never gets its B, so the next B belongs
    # to the write after the reset
    items = [write(GAMMA, NEW, 300), read(GAMMA, 310, NEW)]
    model = judge(items, resets=[200], cut=[f"AW 199 {GAMMA:04x}", "WD 199 00000102", f"AR 199 {GAMMA:04x}"])
    assert model.errors == []
    assert model.writes[0]["data"] == NEW
