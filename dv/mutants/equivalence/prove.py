#!/usr/bin/env python3
"""Prove a mutant equal to the design; exit 0 only when proven.

A harness of a gold and a gate module is proven with eqy. A harness that also holds a miter,
for a mutant that changes state only where the outputs are not defined, is proven by induction
with SymbiYosys on the miter's assertions.
"""

import argparse
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
PACKAGES = [ROOT / "rtl" / "pkg" / "kd_pkg.sv", ROOT / "rtl" / "mpdu" / "kd_mpdu_pkg.sv"]

CONFIG = """[gold]
read_slang {package} {source} --top {name}_gold
prep -top {name}_gold
rename {name}_gold {name}

[gate]
read_slang {package} {source} --top {name}_gate
prep -top {name}_gate
rename {name}_gate {name}

[strategy sat]
use sat
depth 1
"""

MITER = """[options]
mode prove

[engines]
abc pdr

[script]
read_slang {packages} {source} --top {name}_miter
prep -top {name}_miter
flatten

[files]
{files}
"""


def prove(name, build):
    build.mkdir(parents=True, exist_ok=True)
    source = HERE / f"{name}.sv"
    log = build / f"{name}.log"
    if f"module {name}_miter" in source.read_text():
        # Run the miter by induction; sby copies the files into its folder
        config = build / f"{name}.sby"
        files = PACKAGES + [source]
        config.write_text(MITER.format(name=name, source=source.name,
                                       packages=" ".join(path.name for path in PACKAGES),
                                       files="\n".join(str(path) for path in files)))
        command = ["sby", "-f", "-d", str(build / name), str(config)]
        expected = "DONE (PASS"
    else:
        config = build / f"{name}.eqy"
        config.write_text(CONFIG.format(name=name, package=" ".join(str(path) for path in PACKAGES),
                                        source=source))
        command = ["eqy", "-f", "-d", str(build / name), str(config)]
        expected = "Successfully proved designs equivalent"
    print(f"prove: {name}: {command[0]} on {source.name}", flush=True)
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=build, stdout=handle, stderr=subprocess.STDOUT)
    text = log.read_text()
    proven = result.returncode == 0 and expected in text
    print(f"prove: {name}: {'proven equivalent' if proven else 'not proven'}, log in {log}")
    return proven


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="+", help="harnesses, such as m04")
    parser.add_argument("--build", default="build/equivalence")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    results = [prove(name, build) for name in args.names]
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
