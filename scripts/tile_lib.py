import os
import re
import subprocess

# The tile is verilated on its own as a library, and the router sees it through a wrapper.
# Verilator's own hier_block would do the same, but Verilator 5.052 elaborates a parameterized
# hier_block again in the final run (Verilator issue "Parametrized hierarchical blocks are
# broken"), and a flat radix-64 build generates the tile's code once per instance.
LIB = "okr_tile_lib"


def expand(filelist):
    files = []
    with open(filelist) as handle:
        for line in handle:
            line = line.split("//", 1)[0].strip()
            if line.startswith("-f "):
                files += expand(line[3:].strip())
            elif line:
                files.append(line)
    return files


def write_wrapper(lib_dir, variant, rows, cols):
    with open(os.path.join(lib_dir, f"{LIB}.sv")) as handle:
        text = handle.read()

    # Give the library wrapper the tile's name and parameters, and refuse any other parameter set
    header = ("module okr_tile #(\n"
              "    parameter okr_pkg::build_e Build = okr_pkg::BuildDragonfly,\n"
              "    parameter int unsigned NumRows = 8,\n"
              "    parameter int unsigned NumCols = 8\n"
              ") (")
    check = (f"    if (Build != okr_pkg::build_e'({variant}) || NumRows != {rows} || NumCols != {cols})\n"
             f"    begin : g_wrong_library\n"
             f"        $error(\"{LIB} was built for Build={variant} NumRows={rows} NumCols={cols}\");\n"
             f"    end\n\nendmodule")
    text, heads = re.subn(rf"^module {LIB} \(", lambda _: header, text, flags=re.M)
    text, ends = re.subn(r"^endmodule", lambda _: check, text, count=1, flags=re.M)
    text, configs = re.subn(rf'-module "{LIB}"', '-module "okr_tile"', text)

    # The library's final call deletes its model, and the coverage data is written after every
    # final block, so the call is dropped to keep the tile's counters alive until then.
    text, finals = re.subn(rf"^\s*final {LIB}_protectlib_final\(handle__V\);\n", "", text,
                           flags=re.M)
    if (heads, ends, configs, finals) != (1, 1, 1, 1):
        return None

    path = os.path.join(lib_dir, "okr_tile_wrapper.sv")
    with open(path, "w") as handle:
        handle.write(text)
    return path


def build(obj, flags, variant, rows, cols, make_kwargs, log, extra, timed, opt="-O2"):
    """Build the tile library and return the top's sources and the CPU seconds of Verilator and
    of the whole build, with None for the sources on failure. The extra arguments, such as the
    coverage options, go to the library's Verilator run. timed runs a command and returns its
    exit code and CPU seconds, and opt is the optimization of the library's fast code."""
    lib_dir = os.path.abspath(os.path.join(obj, "tile"))
    os.makedirs(lib_dir, exist_ok=True)
    cmd = (["verilator", "--cc", "--lib-create", LIB, "--Mdir", lib_dir, "--top-module", "okr_tile",
            f"-GBuild={variant}", f"-GNumRows={rows}", f"-GNumCols={cols}"] + flags +
           ["-f", "rtl/okr_common.f", "-f", "rtl/okr_router.f", "lint/verilator.vlt"] + list(extra))
    code, verilate = timed(cmd, stdout=log, stderr=subprocess.STDOUT)
    if code != 0:
        return None, verilate, verilate

    # Only the static library is linked, and the top brings its own Verilator runtime. The slow
    # code runs once, at start, and its coverage setup is a single function of thousands of
    # calls that takes minutes to compile with -O1 and seconds with -O0.
    make = ["make", "-C", lib_dir, "-f", "Vokr_tile.mk", f"OPT_FAST={opt}",
            "OPT_SLOW=-O0", "OPT_GLOBAL=-O1", "VK_GLOBAL_OBJS=", f"lib{LIB}.a"]
    code, compile_cpu = timed(make, stdout=log, stderr=subprocess.STDOUT, **make_kwargs)
    if code != 0:
        return None, verilate, verilate + compile_cpu
    wrapper = write_wrapper(lib_dir, variant, rows, cols)
    if wrapper is None:
        log.write(f"tile_lib: unexpected layout of {LIB}.sv\n")
        return None, verilate, verilate + compile_cpu

    files = [f for f in expand("rtl/okr_common.f") + expand("rtl/okr_router.f")
             if os.path.basename(f) != "okr_tile.sv"]
    files += [wrapper, os.path.join(lib_dir, f"lib{LIB}.a"), "dv/accept.vlt"]
    return files, verilate, verilate + compile_cpu
