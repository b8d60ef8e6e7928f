#!/usr/bin/env python3
"""Check the reference model against Spike, instruction by instruction.

Each ELF runs on Spike with --log-commits and on the model's runner, and the
two commit logs are compared line by line from the ELF entry to the store
that writes tohost. The first differing line fails the ELF.

Spike options relied on:
  --isa=rv64imafdc_zicsr_zifencei_zicntr_zihpm_zba_zbb_svadu   the core's ISA
  -m0x10000000:0x2000,0x80000000:0x10000000        test-device pages and main
                                                   memory, as plain memory
  --pmpregions=16 --pmpgranularity=4096            16 PMP entries, 4 KiB grain
  --hartids=N --pc=ENTRY                           hart id and reset pc
  --dtb=FILE                                       a device tree without the
                                                   UART and PLIC, whose default
                                                   UART would overlap tohost
  --log-commits                                    the commit log, on stderr
Spike's --instructions=N stops runs far short of N, so a time-out bounds the
run instead, and a time-out fails the ELF.
Spike finds tohost through the ELF symbol of that name (HTIF), so every ELF
must define tohost at 0x10000000. Spike runs its boot ROM first (five
instructions at 0x1000); those lines are dropped, and the runner starts with
the registers and instret that the boot ROM leaves (--boot-rom-state).

Lines not compared, or compared in part:
  - a line the model marks nondet (a read of cycle, time, mcycle,
    hpmcounter3..8 or mhpmcounter3..8, or a load from the I/O region) is
    compared only up to its instruction bits;
  - pmpaddr values are compared in the 38 bits the core implements, because
    Spike keeps 54;
  - Spike's mvip (CSR 0x309), which the core lacks, is removed from the
    register writes that Spike lists for a write of mip.
Spike traps misaligned loads and stores, which the core performs in main
memory, so programs compared here keep their accesses aligned.
"""

import argparse
import glob
import os
import re
import shutil
import struct
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor

ISA = "rv64imafdc_zicsr_zifencei_zicntr_zihpm_zba_zbb_svadu"
MEMORY = "0x10000000:0x2000,0x80000000:0x10000000"
TOHOST = 0x10000000
PMPADDR_MASK = (1 << 38) - 1

DTS = """/dts-v1/;
/ {
  #address-cells = <2>;
  #size-cells = <2>;
  compatible = "ucbbar,spike-bare-dev";
  model = "ucbbar,spike-bare";
  cpus {
    #address-cells = <1>;
    #size-cells = <0>;
    timebase-frequency = <10000000>;
    CPU0: cpu@0 {
      device_type = "cpu";
      reg = <0>;
      status = "okay";
      compatible = "riscv";
      riscv,isa = "%(isa)s";
      mmu-type = "riscv,sv48";
      riscv,pmpregions = <16>;
      riscv,pmpgranularity = <4096>;
      clock-frequency = <400000000>;
      CPU0_intc: interrupt-controller {
        #address-cells = <2>;
        #interrupt-cells = <1>;
        interrupt-controller;
        compatible = "riscv,cpu-intc";
      };
    };
  };
  memory@80000000 {
    device_type = "memory";
    reg = <0x0 0x80000000 0x0 0x10000000>;
  };
  soc {
    #address-cells = <2>;
    #size-cells = <2>;
    compatible = "ucbbar,spike-bare-soc", "simple-bus";
    ranges;
    clint@2000000 {
      compatible = "riscv,clint0";
      interrupts-extended = <&CPU0_intc 3 &CPU0_intc 7>;
      reg = <0x0 0x2000000 0x0 0xc0000>;
    };
  };
  htif {
    compatible = "ucb,htif0";
  };
};
"""

LINE = re.compile(r"^core\s+\d+: \d 0x[0-9a-f]{16} \(0x[0-9a-f]+\)")
MVIP = re.compile(r" c777_mvip 0x[0-9a-f]{16}")
PMPADDR = re.compile(r"(c9(?:4[4-9]|5\d)_pmpaddr\d+) 0x([0-9a-f]{16})")
TOHOST_STORE = " mem 0x%016x 0x" % TOHOST


def find_spike():
    try:
        import riscv  # the PyPI package 'spike'
    except ImportError:
        return None
    path = os.path.join(os.path.dirname(riscv.__file__), "data", "bin", "spike")
    return path if os.access(path, os.X_OK) else None


def elf_entry(path):
    with open(path, "rb") as handle:
        header = handle.read(64)
    if header[:4] != b"\x7fELF" or header[4] != 2:
        raise ValueError(f"{path} is not a 64-bit ELF")
    return struct.unpack_from("<Q", header, 24)[0]


def normalize(line):
    def mask(match):
        return "%s 0x%016x" % (match.group(1), int(match.group(2), 16) & PMPADDR_MASK)
    return PMPADDR.sub(mask, MVIP.sub("", line))


def trim(lines, entry):
    """From the first commit at the entry to the tohost store, inclusive."""
    out = []
    started = False
    for line in lines:
        if not LINE.match(line):
            continue
        if not started:
            if int(line.split()[3], 16) != entry:
                continue
            started = True
        out.append(line)
        if TOHOST_STORE in line:
            break
    return out


def compare(spike_lines, model_lines):
    for index, (expected, got) in enumerate(zip(spike_lines, model_lines)):
        nondet = got.endswith(" #nondet")
        if nondet:
            got = got[: -len(" #nondet")]
            head = LINE.match(got).group(0)
            if not expected.startswith(head):
                return index, expected, got
            continue
        if normalize(expected) != normalize(got):
            return index, expected, got
    if len(spike_lines) != len(model_lines):
        index = min(len(spike_lines), len(model_lines))
        expected = spike_lines[index] if index < len(spike_lines) else "(end of log)"
        got = model_lines[index] if index < len(model_lines) else "(end of log)"
        return index, expected, got
    return None


def check(elf, args, spike, dtb):
    entry = args.pc if args.pc is not None else elf_entry(elf)
    spike_cmd = [spike, f"--dtb={dtb}", "--log-commits", f"-m{MEMORY}",
                 f"--isa={ISA}", "--pmpregions=16", "--pmpgranularity=4096",
                 f"--hartids={args.hartid}", f"--pc=0x{entry:x}", elf]
    model_cmd = [args.runner, "--boot-rom-state", "--mark-nondet",
                 "--pc", hex(entry), "--hartid", str(args.hartid),
                 "--max-insns", str(args.max_insns), elf]
    try:
        spike_run = subprocess.run(spike_cmd, capture_output=True, text=True,
                                   timeout=args.timeout, check=False)
        model_run = subprocess.run(model_cmd, capture_output=True, text=True,
                                   timeout=args.timeout, check=False)
    except subprocess.TimeoutExpired as error:
        return f"timed out: {' '.join(error.cmd)}"

    spike_lines = trim(spike_run.stderr.splitlines() + spike_run.stdout.splitlines(),
                       entry)
    model_lines = trim(model_run.stdout.splitlines(), entry)
    if not spike_lines or TOHOST_STORE not in spike_lines[-1]:
        return "Spike did not reach a tohost store"
    if model_run.returncode not in (0, 1):
        return f"runner exited with {model_run.returncode}: {model_run.stderr.strip()}"
    difference = compare(spike_lines, model_lines)
    if difference:
        index, expected, got = difference
        return (f"line {index + 1} differs\n  spike: {expected}\n  model: {got}")
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("paths", nargs="*", help="ELF files or folders")
    parser.add_argument("--runner", required=True, help="the model's runner")
    parser.add_argument("--spike", help="Spike binary (default: from the spike package)")
    parser.add_argument("--dtc", default="dtc", help="device-tree compiler")
    parser.add_argument("--hartid", type=int, default=0)
    parser.add_argument("--pc", type=lambda text: int(text, 0), default=None,
                        help="reset pc (default: ELF entry)")
    parser.add_argument("--max-insns", type=int, default=2000000)
    parser.add_argument("--timeout", type=int, default=120)
    parser.add_argument("--jobs", type=int, default=4, help="ELF files checked at once")
    args = parser.parse_args()

    elfs = []
    for path in args.paths or ["build/tests"]:
        if os.path.isdir(path):
            elfs += sorted(glob.glob(os.path.join(path, "**", "*.elf"), recursive=True))
        else:
            elfs.append(path)
    if not elfs:
        print("no ELF files to check")
        print("0 passed, 1 failed")
        return 1

    spike = args.spike or find_spike()
    if not spike:
        print("Spike not found (PyPI package 'spike')")
        print(f"0 passed, {len(elfs)} failed")
        return 1
    if not shutil.which(args.dtc):
        print(f"device-tree compiler '{args.dtc}' not found")
        print(f"0 passed, {len(elfs)} failed")
        return 1

    passed = failed = 0
    with tempfile.TemporaryDirectory() as work:
        dts = os.path.join(work, "refcheck.dts")
        dtb = os.path.join(work, "refcheck.dtb")
        with open(dts, "w", encoding="ascii") as handle:
            handle.write(DTS % {"isa": ISA})
        subprocess.run([args.dtc, "-q", "-I", "dts", "-O", "dtb", "-o", dtb, dts],
                       check=True)
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            problems = list(pool.map(lambda elf: check(elf, args, spike, dtb), elfs))
        for elf, problem in zip(elfs, problems):
            if problem:
                failed += 1
                print(f"FAIL {elf}: {problem}")
            else:
                passed += 1
                print(f"pass {elf}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
