#!/usr/bin/env python3
"""Release documents against the RTL packages and the test lists."""

import argparse
import fnmatch
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


class Checker:
    def __init__(self):
        self.failures = []
        self.checks = 0

    def fail(self, where, message):
        self.failures.append(f"{where}: {message}")

    def expect(self, condition, where, message):
        self.checks += 1
        if not condition:
            self.fail(where, message)


# ---------------------------------------------------------------------------
# Package constants and packed layouts
# ---------------------------------------------------------------------------

def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def evaluate(expression, values):
    expression = expression.strip()
    sized = re.fullmatch(r"(\d+)?'([dhb])([0-9a-fA-F_]+)", expression)
    if sized:
        base = {"d": 10, "h": 16, "b": 2}[sized.group(2)]
        return int(sized.group(3).replace("_", ""), base)
    text = re.sub(r"\$clog2\(", "clog2(", expression)
    text = re.sub(r"\b[A-Za-z_]\w*\b",
                  lambda m: m.group(0) if m.group(0) == "clog2" else str(values[m.group(0)]),
                  text)
    text = text.replace("/", "//")

    def clog2(value):
        return max(0, (value - 1).bit_length())

    return eval(text, {"__builtins__": {}}, {"clog2": clog2})


class Package:
    """Integer parameters, enums and packed struct widths of one or more packages."""

    def __init__(self, paths):
        self.values = {}
        self.enums = {}
        self.types = {}
        self.structs = {}
        for path in paths:
            self.read(strip_comments(path.read_text()))

    def width(self, declaration):
        declaration = declaration.strip()
        match = re.fullmatch(r"(?:logic|bit)\s*((?:\[[^\]]+\]\s*)*)", declaration)
        if match:
            width = 1
            for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", match.group(1)):
                width *= evaluate(high, self.values) - evaluate(low, self.values) + 1
            return width
        match = re.fullmatch(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)", declaration)
        if match and match.group(1) in self.types:
            width = self.types[match.group(1)]
            for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", match.group(2)):
                width *= evaluate(high, self.values) - evaluate(low, self.values) + 1
            return width
        raise KeyError(declaration)

    def read(self, text):
        statements = re.split(r";", text)
        for statement in statements:
            statement = " ".join(statement.split())
            param = re.match(r"localparam (?:int unsigned|logic \[[^\]]+\]) (\w+) = (.+)$", statement)
            if param:
                try:
                    self.values[param.group(1)] = evaluate(param.group(2), self.values)
                except (KeyError, SyntaxError, NameError, TypeError):
                    pass
        for match in re.finditer(r"typedef enum logic\s*\[([^\]]+)\]\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            high, low = match.group(1).split(":")
            members = {}
            for name, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", match.group(2)):
                members[name] = evaluate(value, self.values)
            self.enums[match.group(3)] = members
            self.types[match.group(3)] = evaluate(high, self.values) - evaluate(low, self.values) + 1
        for match in re.finditer(r"typedef (logic\s*(?:\[[^\]]+\]\s*)+)(\w+)\s*;", text):
            self.types[match.group(2)] = self.width(match.group(1))
        for match in re.finditer(r"typedef struct packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
            fields = []
            for line in match.group(1).split(";"):
                line = " ".join(line.split())
                if not line:
                    continue
                declaration, name = line.rsplit(" ", 1)
                fields.append((name, self.width(declaration)))
            self.structs[match.group(2)] = fields
            self.types[match.group(2)] = sum(width for _name, width in fields)

    def ranges(self, struct):
        """Bit ranges of a struct's fields, most significant first."""
        fields = self.structs[struct]
        high = sum(width for _name, width in fields) - 1
        result = []
        for name, width in fields:
            result.append((name, high, high - width + 1))
            high -= width
        return result


# ---------------------------------------------------------------------------
# reStructuredText list tables
# ---------------------------------------------------------------------------

def list_tables(text):
    """Tables by caption; each row is a list of cell texts."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        match = re.match(r"\.\. list-table::\s*(.*)$", lines[index])
        if not match:
            index += 1
            continue
        caption = match.group(1).strip()
        rows = []
        index += 1
        while index < len(lines) and (lines[index].startswith(" ") or not lines[index].strip()):
            line = lines[index]
            row = re.match(r"\s+\* - ?(.*)$", line)
            cell = re.match(r"\s+- ?(.*)$", line)
            if row:
                rows.append([row.group(1).strip()])
            elif cell and rows:
                rows[-1].append(cell.group(1).strip())
            elif rows and line.strip() and not line.strip().startswith(":"):
                rows[-1][-1] += " " + line.strip()
            index += 1
        tables.append((caption, rows))
    return tables


def find_table(checker, tables, caption, where):
    for name, rows in tables:
        if name == caption or (caption and name.startswith(caption)):
            return rows
    checker.fail(where, f"no table headed '{caption}'")
    return None


def literal(cell):
    return cell.strip().strip("`").strip()


# ---------------------------------------------------------------------------
# Interface specification against the packages
# ---------------------------------------------------------------------------

def check_interface(checker, package, control):
    where = "doc/interface.rst"
    tables = list_tables((ROOT / where).read_text())

    # Counters
    for caption, enum, prefix in (("Link counters", "ksc_link_counter_e", "LCNT_"),
                                  ("Port counters", "ksc_port_counter_e", "PCNT_")):
        rows = find_table(checker, tables, caption, where)
        if rows is None:
            continue
        listed = {}
        for row in rows[1:]:
            listed[prefix + row[1]] = int(row[0])
        checker.expect(listed == package.enums[enum], where,
                       f"{caption} {sorted(listed.items(), key=lambda i: i[1])} differ from "
                       f"{enum} {sorted(package.enums[enum].items(), key=lambda i: i[1])}")

    # Release records
    rows = find_table(checker, tables, "Release records", where)
    if rows is not None:
        listed = {"REC_" + row[1]: int(row[0]) for row in rows[1:]}
        checker.expect(listed == package.enums["ksc_release_rec_e"], where,
                       f"release records {listed} differ from ksc_release_rec_e")

    # Global registers: address and name
    rows = find_table(checker, tables, "Global registers", where)
    if rows is not None:
        listed = {}
        for row in rows[1:]:
            listed["KSC_REG_" + row[1]] = int(literal(row[0]), 16)
        rtl = {name: value for name, value in package.values.items()
               if name.startswith("KSC_REG_") and not name.endswith("_BASE")}
        checker.expect(listed == rtl, where, f"global registers {listed} differ from the package {rtl}")

    # Interrupt bits, in the text of IRQ_STATUS
    irq_names = {"restart": "RESTART", "lane down": "LANE_DOWN", "lane up": "LANE_UP",
                 "decoder fault": "DECODER_FAULT", "forwarded write failed": "FWD_FAIL",
                 "configuration error": "CONFIG_ERROR", "numbering error": "NUMBERING",
                 "release word lost": "WORD_DROP", "reference erasure": "REFERENCE"}
    if rows is not None:
        irq = [row for row in rows if row[1] == "IRQ_STATUS"]
        checker.expect(len(irq) == 1, where, "no IRQ_STATUS row")
        if irq:
            listed = {}
            for bit, text in re.findall(r"\[(\d+)\] ([a-z ]+?)(?:,|$)", irq[0][3]):
                if text.strip() not in irq_names:
                    checker.fail(where, f"IRQ_STATUS bit {bit} '{text}' has no package name")
                    continue
                listed["KSC_IRQ_" + irq_names[text.strip()]] = int(bit)
            rtl = {name: value for name, value in package.values.items()
                   if name.startswith("KSC_IRQ_") and name != "KSC_IRQ_W"}
            checker.expect(listed == rtl, where, f"IRQ_STATUS bits {listed} differ from {rtl}")

    # Forwarding registers
    for name, rows in tables:
        if rows and rows[0][:2] == ["offset", "name"]:
            listed = {row[1]: int(literal(row[0]), 16) for row in rows[1:]}
            rtl = {name.replace("KSC_", "").replace("_OFFSET", ""): value
                   for name, value in control.values.items() if name.endswith("_OFFSET")}
            checker.expect(listed == rtl, where, f"forwarding offsets {listed} differ from {rtl}")

    # Transmit registers
    for name, rows in tables:
        if rows and rows[0] == ["address", "name", "fields", "reset"]:
            listed = {}
            for row in rows[1:]:
                address = literal(row[0]).split("`")[0].strip()
                key = "KSC_TX_REG_PATCH_BASE" if row[1].startswith("PATCH_CFG") else "KSC_TX_REG_" + row[1]
                listed[key] = int(address, 16)
            rtl = {name: value for name, value in package.values.items() if name.startswith("KSC_TX_REG_")}
            checker.expect(listed == rtl, where, f"transmit registers {listed} differ from {rtl}")

    # Bit layouts of the packed formats
    layouts = (("Segment header", "ksc_seg_header_t"), ("Patch beat", "ksc_patch_beat_t"))
    for caption, struct in layouts:
        rows = find_table(checker, tables, caption, where)
        if rows is None:
            continue
        listed = []
        for row in rows[1:]:
            bits = row[0].split(":")
            listed.append((int(bits[0]), int(bits[-1])))
        rtl = [(high, low) for _name, high, low in package.ranges(struct)]
        checker.expect(listed == rtl, where, f"{caption} bits {listed} differ from {struct} {rtl}")

    # Field lists written in the text
    text = (ROOT / where).read_text()
    inline = {"ksc_late_beat_t": r"``ksc_late_beat_t``: (.*?)\) is sent",
              "ksc_defect_record_t": r"A record is (.*?)\. Records"}
    for struct, pattern in inline.items():
        match = re.search(pattern, text)
        if not match:
            checker.fail(where, f"no field list of {struct}")
            continue
        listed = [tuple(int(b) for b in (bits.split(":") * 2)[:2])
                  for bits in re.findall(r"\[(\d+(?::\d+)?)\]", match.group(1))]
        rtl = [(high, low) for name, high, low in package.ranges(struct) if name != "reserved"]
        checker.expect(listed == rtl, where, f"{struct} fields {listed} differ from {rtl}")


# ---------------------------------------------------------------------------
# Tests, targets and proofs named in the documents
# ---------------------------------------------------------------------------

TEST_PREFIXES = ("top_", "rxlink_", "release_", "xbar_", "control_", "cell_store_", "recon_",
                 "formal_", "coder_", "txlink_", "counters_", "rx_top_reset_", "regs_header_",
                 "common_", "crc_", "fifo_", "ram_")


def test_names():
    names = set()
    # The test lists of make test and the lists that targets outside CI read
    for path in [*ROOT.glob("dv/**/*.tests"), *ROOT.glob("dv/**/*.list")]:
        for line in path.read_text().splitlines():
            if line.strip() and not line.lstrip().startswith("#"):
                names.add(line.split()[0])
    return names


def make_targets():
    targets = set()
    for path in [ROOT / "Makefile", *ROOT.glob("tools/*.mk"), *ROOT.glob("dv/**/*.mk")]:
        for line in path.read_text().splitlines():
            match = re.match(r"^([a-z][\w-]*):(?!=)", line)
            if match:
                targets.add(match.group(1))
    return targets


def proofs():
    text = (ROOT / "dv/formal/formal.mk").read_text()
    return set(re.findall(r"^\s+(\w+\.\w+)\s*\\?$", text, flags=re.M))


def check_names(checker, path, tests, targets, proof_names):
    where = str(path.relative_to(ROOT))
    text = path.read_text()
    for span in re.findall(r"``([^`]+)``|`([^`]+)`", text):
        span = span[0] or span[1]
        command = re.match(r"make ([a-z][\w-]*)", span)
        if command:
            checker.expect(command.group(1) in targets, where, f"'{span}' names no make target")
            selected = re.search(r"TESTS=['\"]?([^'\"]+)['\"]?", span)
            if selected:
                for pattern in selected.group(1).split():
                    checker.expect(any(fnmatch.fnmatchcase(name, pattern) for name in tests), where,
                                   f"'{pattern}' in '{span}' matches no test")
            continue
        for word in span.replace(",", " ").split():
            if word.startswith(TEST_PREFIXES) and re.fullmatch(r"[\w*?\[\]]+", word):
                checker.expect(any(fnmatch.fnmatchcase(name, word) for name in tests), where,
                               f"'{word}' matches no test in dv/**/*.tests or dv/**/*.list")
            elif re.fullmatch(r"(xbar|window|release|pack|recon)\.\w+", word):
                checker.expect(word in proof_names, where, f"proof '{word}' is not in dv/formal/formal.mk")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    checker = Checker()
    package = Package([ROOT / "rtl/common/ksc_pkg.sv"])
    control = Package([ROOT / "rtl/rx/ksc_rx_control_pkg.sv"])
    check_interface(checker, package, control)
    tests = test_names()
    targets = make_targets()
    proof_names = proofs()
    for path in [ROOT / "README.md", *sorted(ROOT.glob("doc/*.rst"))]:
        check_names(checker, path, tests, targets, proof_names)
    for failure in checker.failures:
        print(failure)
    print(f"docs: {checker.checks} checks, {len(checker.failures)} mismatches")
    return 1 if checker.failures else 0


if __name__ == "__main__":
    sys.exit(main())
