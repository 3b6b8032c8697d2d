"""Sources and checkers of the ECMP manager tests"""

from pathlib import Path

REPO = Path(__file__).resolve().parents[4]

ECMP_FILES = [
    "rtl/ecmp/apl_ecmp_pkg.sv",
    "rtl/ecmp/apl_ecmp_command.sv",
    "rtl/ecmp/apl_ecmp_members.sv",
    "rtl/ecmp/apl_ecmp_map.sv",
    "rtl/ecmp/apl_ecmp_ports.sv",
    "rtl/ecmp/apl_ecmp_manager.sv",
    "dv/sva/apl_handshake_chk.sv",
    "dv/sva/apl_ecmp_chk.sv",
    "dv/sva/apl_ecmp_members_chk.sv",
    "dv/sva/apl_ecmp_binds.sv",
]


def listed(file_list):
    """Repository paths named by a .f file, relative to the file itself"""
    path = REPO / file_list
    if not path.exists():
        return set()
    names = set()
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("//", "#", "+", "-")):
            names.add((path.parent / line).resolve().relative_to(REPO).as_posix())
    return names


# Leave out what the shared file lists already compile
SHARED = listed("rtl/apl_sources.f") | listed("dv/sva/apl_sva.f")
SOURCES = [name for name in ECMP_FILES if name not in SHARED]
SOURCES.append("dv/tests/unit/ecmp/apl_ecmp_tb.sv")
