"""Libraries, sources and job helpers shared by the eqcheck scripts."""
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
LIB_DIR = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7", "lib", "NLDM")
CELL_LIBS = ["asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
             "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
             "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"]
MACRO_LIBS = ["fakeram7_64x256.lib", "fakeram7_256x256.lib", "fakeram7_2048x39.lib"]
MACROS = [os.path.splitext(name)[0] for name in MACRO_LIBS]


def rtl_sources(absolute=True, design="stn_top"):
    """The RTL files of rtl/<design>.f, absolute or relative to the repository"""
    sources = []
    with open(os.path.join(ROOT, "rtl", design + ".f")) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line and not line.startswith(("#", "+", "-")):
                sources.append(os.path.join(ROOT, line) if absolute else line)
    return sources


def quoted(items):
    return "[" + ", ".join("'%s'" % item for item in items) + "]"


def run(command, log):
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        with open(log) as handle:
            sys.stdout.write(handle.read()[-3000:])
        raise SystemExit("%s failed (exit %d), see %s" % (command[0], result.returncode, log))
