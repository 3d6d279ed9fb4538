"""Candidate lines and the fixed fault operators of the mutant table."""
import re
import sys
from pathlib import Path

# Fixed operator list: the first that applies to a line gives its fault.
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" + 1'b1", " - 1'b1"),
    (" - 1'b1", " + 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    (" >> ", " << "),
    ("1'b1;", "1'b0;"),
    ("1'b0;", "1'b1;"),
    ("(!", "("),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|count|cnt|credit|done|req|ack|sof|eol|eof|flush|busy|"
    r"release|start|full|empty|ptr|last|first|pending|grant|stall|outstanding")
SKIP = re.compile(r"^\s*(//|/\*|\*|localparam|parameter|input|output|`|module|endmodule|genvar|for\s*\()")

UNIT_TESTS = {
    "stn_snr": "unit/snr",
    "stn_me": "unit/me",
    "stn_band": "unit/band",
    "stn_refrd": "unit/refrd",
    "stn_wr": "write_error",
    "stn_regs": "stats_first_frame",
    "stn_ingress": "short_line",
    "stn_tnr": "multi_frame_motion",
    "stn_dm_ring": "unit/dm_ring",
    "stn_dm_green": "unit/dm_color",
    "stn_dm_rb": "unit/dm_color",
    "stn_dm_stage_side": "unit/dm_color",
    "stn_dm_chroma": "unit/dm_chroma",
    "stn_dm_regs": "dm_illegal_geometry_twice",
    "stn_hdr_pair": "hdr_late_partner_inside",
    "stn_hdr_ring": "hdr_small_frames",
    "stn_hdr_motion": "unit/hdr_dsp",
    "stn_hdr_merge": "unit/hdr_dsp",
    "stn_hdr_regs": "hdr_illegal_geometry",
    "stn_stream_out": "unit/dm_chroma",
    "stn_ltm_luma": "unit/ltm_pyramid",
    "stn_ltm_reduce": "unit/ltm_pyramid",
    "stn_ltm_store": "ltm_two_contexts_wait",
    "stn_ltm_ring": "ltm_short_line_top",
    "stn_ltm_collapse": "unit/ltm_collapse",
    "stn_ltm_collapse0": "unit/ltm_collapse",
    "stn_ltm_gain": "unit/ltm_collapse",
    "stn_ltm_regs": "ltm_register_write_mid_frame",
    "stn_ltm_regs_stats": "ltm_histogram_frames",
}

# Common cells drawn under the unit or cell whose test exercises them
CELL_UNITS = {
    "stn_ring": "stn_dm_ring",
    "stn_ring_store": "stn_dm_ring",
    "stn_ring_sched": "stn_dm_ring",
    "stn_credit_fifo": "stn_stream_out",
}


def unit_of(path):
    stem = Path(path).stem
    if stem in CELL_UNITS:
        return CELL_UNITS[stem]
    for unit in sorted(UNIT_TESTS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return None


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if old in code:
            index = code.index(old)
            return text[:index] + new + text[index + len(old):]
    return None


def candidates(files):
    for path in files:
        unit = unit_of(path)
        if unit is None:
            continue
        for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
            if SKIP.match(text) or not text.strip():
                continue
            new = mutate(text)
            if new is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
            yield kind, path, number, unit, text.strip(), new.strip()


if __name__ == "__main__":
    for row in candidates(sorted(sys.argv[1:])):
        print("\t".join(str(field) for field in row))
