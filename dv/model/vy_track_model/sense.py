"""Strobe-page reader: sorts accepted beats into reads, drops faulty reads and measures
the valley of every complete soft read."""

from .arith import BEATS_PER_PAGE, STROBES, gap_counts, sense_header, valley

IDLE, READING, DRAINING = range(3)


class SenseReader:
    def __init__(self, blocks):
        self.blocks = blocks
        self.mode = IDLE
        self.in_page = False
        self.page_tuser = None
        self.page_beats = []
        self.read = None

    def beat(self, tuser, tlast, tdata, page_types):
        """Checks one beat, returns the outcomes it causes: ("drop",) or
        ("read", block, ptype, valley), valley None for a step-0 read."""
        if self.in_page:
            return self._inner_beat(tuser, tlast, tdata)

        header = sense_header(tuser)
        outcomes = []
        if header["strobe"] == 0:
            if self.mode == READING:
                outcomes.append(("drop",))
            if (header["step"] == 3 or header["block"] >= self.blocks
                    or header["ptype"] >= page_types):
                return outcomes + self._drop(tlast)
            self.mode = READING
            self.read = dict(header, count=STROBES[header["step"]], next=0, offsets=[], pages=[])
        elif self.mode == DRAINING:
            self.in_page = not tlast
            return outcomes
        elif self.mode == IDLE:
            return self._drop(tlast)
        else:
            read = self.read
            if (header["strobe"] != read["next"] or header["offset"] <= read["offsets"][-1]
                    or any(header[key] != read[key] for key in ("block", "ptype", "step"))):
                return self._drop(tlast)

        self.in_page = True
        self.page_tuser = tuser
        self.page_beats = []
        return outcomes + self._inner_beat(tuser, tlast, tdata)

    def _inner_beat(self, tuser, tlast, tdata):
        if self.mode == DRAINING:
            self.in_page = not tlast
            return []
        index = len(self.page_beats)
        if (tuser != self.page_tuser or (tlast and index + 1 < BEATS_PER_PAGE)
                or (index + 1 == BEATS_PER_PAGE and not tlast)):
            return self._drop(tlast)
        self.page_beats.append(tdata)
        if not tlast:
            return []

        self.in_page = False
        read = self.read
        read["pages"].append(self.page_beats)
        read["offsets"].append(sense_header(tuser)["offset"])
        read["next"] += 1
        if read["next"] < read["count"]:
            return []
        self.mode = IDLE
        self.read = None
        if read["count"] == 1:
            return [("read", read["block"], read["ptype"], None)]
        counts = gap_counts(read["pages"])
        return [("read", read["block"], read["ptype"], valley(counts, read["offsets"]))]

    def _drop(self, tlast):
        self.mode = DRAINING
        self.read = None
        self.in_page = not tlast
        return [("drop",)]
