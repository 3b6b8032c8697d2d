"""Sources and checkers of the control unit tests"""

from pathlib import Path

REPO = Path(__file__).resolve().parents[4]

CONTROL_FILES = [
    "rtl/ctrl/apl_ram_queue.sv",
    "rtl/ctrl/apl_command_queue.sv",
    "rtl/ctrl/apl_completion_queue.sv",
    "rtl/ctrl/apl_axi_command.sv",
    "rtl/ctrl/apl_command_check.sv",
    "rtl/ctrl/apl_dispatcher.sv",
    "rtl/ctrl/apl_commit_sequencer.sv",
    "rtl/ctrl/apl_error_log.sv",
    "rtl/ctrl/apl_registers.sv",
    "rtl/ctrl/apl_control.sv",
    "dv/sva/apl_handshake_chk.sv",
    "dv/sva/apl_fifo_chk.sv",
    "dv/sva/apl_ram_queue_chk.sv",
    "dv/sva/apl_prim_binds.sv",
    "dv/sva/apl_axi_chk.sv",
    "dv/sva/apl_axil_chk.sv",
    "dv/sva/apl_control_chk.sv",
    "dv/sva/apl_dispatcher_chk.sv",
    "dv/sva/apl_error_log_chk.sv",
    "dv/sva/apl_ctrl_binds.sv",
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
SOURCES = [
    name
    for name in CONTROL_FILES
    if name not in listed("rtl/apl_sources.f") | listed("dv/sva/apl_sva.f")
] + ["dv/tests/unit/ctrl/apl_control_tb.sv"]
