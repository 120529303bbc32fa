#!/usr/bin/env python3
import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# UNITS
# Name, RTL files and the tests that can catch a fault in them. The first test
# with a bench under dv/unit is named, otherwise the last, a top-level test.
UNITS = [
    ("droop_agent", ["rtl/hrt_droop_agent.sv"], ["droop_agent"]),
    ("actuator", ["rtl/hrt_actuator*.sv"], ["actuator"]),
    ("configuration", ["rtl/hrt_config*.sv"], ["config"]),
    ("sequencer", ["rtl/hrt_sequencer.sv"], ["sequencer", "config"]),
    ("activity_estimator", ["rtl/hrt_activity_estimator.sv", "rtl/hrt_estimator_*.sv"], ["estimator"]),
    ("calibration", ["rtl/hrt_calibration.sv"], ["calibration", "estimator"]),
    ("limit_controller", ["rtl/hrt_limit_controller.sv", "rtl/hrt_pi_loop.sv"], ["limits"]),
    ("thermal_limiter", ["rtl/hrt_thermal_*.sv"], ["thermal", "limits"]),
    ("allocator", ["rtl/hrt_allocator*.sv", "rtl/hrt_divider.sv"], ["allocator"]),
    ("ramp_limiter", ["rtl/hrt_ramp_*.sv", "rtl/hrt_ramp_limiter.sv"], ["ramp"]),
    ("monitor", ["rtl/hrt_monitor*.sv"], ["monitor", "dir_reset_values"]),
]


def test_for(choices):
    for test in choices:
        if glob.glob(f"dv/unit/{test}/tb_*.sv"):
            return test
    return choices[-1]


COLUMNS = ["id", "unit", "file", "line", "operator", "class", "old", "new", "test", "waiver"]
BANNER = ("# Deliberate test bugs. Each row is applied to a copy of the RTL by "
          "scripts/mutants_run.py, never to the product.")

# LEXER
TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<sized>\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<fill>'[01xXzZ])
  | (?P<decimal>\d[\d_]*)
  | (?P<name>[A-Za-z_$][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|::|\+:|-:|\*\*|'\{|[-+*/%&|^~!<>=?:;,.()\[\]{}'#@])
""", re.VERBOSE)

KEYWORDS = {
    "if", "else", "case", "unique", "priority", "for", "begin", "end", "assign", "return",
    "always_ff", "always_comb", "always_latch", "always", "initial", "function", "endfunction",
    "module", "endmodule", "import", "typedef", "localparam", "parameter", "logic", "endcase",
    "generate", "endgenerate", "genvar", "automatic", "default", "int", "unsigned", "signed",
}
DECL_START = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|shortint|longint|genvar|localparam|parameter|"
    r"typedef|input|output|inout|var|automatic|const|static|import|module|function|"
    r"endfunction|endmodule|task|endtask|interface|package)\b")
USER_DECL = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?(\s+signed)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*)*\s*;$")
STRUCTURAL = re.compile(
    r"^((end|begin|else|endcase|endgenerate|generate|fork|join)\b\s*)+(:\s*\w+)?$"
    r"|^(always_ff|always_comb|always_latch|always|initial|for)\b"
    r"|^[)#]")
CASE_LABEL = re.compile(r"^((?:[A-Za-z_]\w*|\d+)(?:\s*,\s*(?:[A-Za-z_]\w*|\d+))*)\s*:(?!:)\s*")
CHECKS = re.compile(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|display|warning|info)")
CONTROL_NAME = re.compile(
    r"(^|_)(state|valid|ready|done|start|abort|busy|active|enable|en|ack|req|request|fault|"
    r"seen|t0|timeout|watchdog|stage|phase|issuing|primed|finish|first|last|lock|commit|"
    r"pending|flag|over|error|irq)(_[dq])?$")
ZERO = re.compile(r"^('0|0|\d+\s*'[bBdDhHoO]\s*0+|'\{default:\s*'0\})$")

COMPARE = {"<": "<=", "<=": "<", ">": ">=", ">=": ">", "==": "!=", "!=": "=="}
SWAP = dict(COMPARE, **{"+": "-", "-": "+", "&&": "||", "||": "&&", "&": "|", "|": "&"})
LOGICAL = {"&&", "||", "!"}
OPERAND_END = {"name", "sized", "fill", "decimal"}


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comment(text, in_block):
    code = ""
    index = 0
    while index < len(text):
        if in_block:
            close = text.find("*/", index)
            if close < 0:
                return code, True
            index = close + 2
            in_block = False
        elif text.startswith("//", index):
            break
        elif text.startswith("/*", index):
            in_block = True
            index += 2
        elif text[index] == '"':
            close = text.find('"', index + 1)
            close = len(text) if close < 0 else close + 1
            code += text[index:close]
            index = close
        else:
            code += text[index]
            index += 1
    return code, in_block


# LINE WALK
def logic_lines(path):
    """Yield (number, text) for the lines of logic outside headers, instances and assertions."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    in_block = False
    skip_depth = 0
    ifdef_stack = []
    in_header = False
    typedef_open = False
    instance_depth = 0
    for number, text in enumerate(lines, start=1):
        code, in_block = strip_comment(text, in_block)
        stripped = code.strip()
        directive = re.match(r"^`(ifndef|ifdef|else|elsif|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, macro = directive.groups()
            if kind in ("ifdef", "ifndef"):
                skipped = kind == "ifndef" and macro == "SYNTHESIS"
                ifdef_stack.append(skipped)
                skip_depth += skipped
            elif kind == "endif" and ifdef_stack:
                skip_depth -= ifdef_stack.pop()
            elif kind in ("else", "elsif") and ifdef_stack:
                skip_depth -= ifdef_stack[-1]
                ifdef_stack[-1] = False
            continue
        if skip_depth or not stripped or stripped.startswith("`"):
            continue
        if re.match(r"^module\b", stripped):
            in_header = True
        if in_header:
            if re.match(r"^\)\s*;$", stripped):
                in_header = False
            continue
        if typedef_open or re.match(r"^typedef\s+(enum|struct|union)\b", stripped):
            typedef_open = "}" not in stripped
            continue
        if instance_depth:
            instance_depth += stripped.count("(") - stripped.count(")")
            if instance_depth <= 0 and stripped.endswith(";"):
                instance_depth = 0
            continue
        first = re.match(r"^(\w+)\s+(#\s*\(|\w+\s*\()", stripped)
        if first and first.group(1) not in KEYWORDS:
            instance_depth = max(stripped.count("(") - stripped.count(")"), 1)
            continue
        if "\t" in text or CHECKS.search(stripped):
            continue
        if DECL_START.match(stripped) or USER_DECL.match(stripped):
            continue
        label = CASE_LABEL.match(stripped)
        body = stripped[label.end():] if label else stripped
        if not body or body == ";" or STRUCTURAL.match(body):
            continue
        yield number, text


# OPERATORS
def depths(tokens):
    """Bracket depth and paren depth before each token."""
    square = paren = 0
    result = []
    for kind, value, _, _ in tokens:
        if value == "]":
            square -= 1
        if value == ")":
            paren -= 1
        result.append((square, paren))
        if value == "[":
            square += 1
        if value == "(":
            paren += 1
    return result


def assignment_index(tokens, levels):
    """Index of the assignment operator when the tokens before it form a target."""
    start = 0
    if tokens and tokens[0][1] == "assign":
        start = 1
    for index in range(start, len(tokens)):
        kind, value, _, _ = tokens[index]
        square, paren = levels[index]
        if value in ("=", "<=") and square == 0 and paren == 0:
            return index if index > start else None
        if square == 0 and kind == "op" and value not in ("[", "]", ".", "{", "}", ","):
            return None
        if square == 0 and kind == "name" and value in KEYWORDS:
            return None
    return None


def is_binary(tokens, index):
    if index == 0:
        return True
    kind, value, _, _ = tokens[index - 1]
    return kind in OPERAND_END or value in (")", "]", "}")


def matching_paren(tokens, index):
    depth = 0
    for position in range(index, len(tokens)):
        if tokens[position][1] == "(":
            depth += 1
        elif tokens[position][1] == ")":
            depth -= 1
            if depth == 0:
                return position
    return None


def zero_members(source):
    """Enum members whose value is zero."""
    names = set()
    for body in re.findall(r"typedef\s+enum\b[^{]*\{([^}]*)\}", source):
        value = 0
        for member in body.split(","):
            parts = member.split("=")
            name = parts[0].strip()
            if len(parts) > 1:
                number = re.match(r"^\s*(?:\d+\s*'[dD])?\s*(\d+)\s*$", parts[1])
                value = int(number.group(1)) if number else None
            if name and value == 0:
                names.add(name)
            value = None if value is None else value + 1
    return names


def mutate(code, lhs_enum, zero_names):
    """First operator of the fixed list that fits the line: (operator, new code) or None."""
    tokens = tokenize(code)
    if not tokens:
        return None
    levels = depths(tokens)
    label_end = 0
    label = CASE_LABEL.match(code.lstrip())
    if label:
        offset = len(code) - len(code.lstrip()) + label.end()
        while label_end < len(tokens) and tokens[label_end][2] < offset:
            label_end += 1
    body = tokens[label_end:]
    body_levels = levels[label_end:]

    # Inverted condition
    for index, (kind, value, _, _) in enumerate(body):
        if kind == "name" and value == "if" and index + 1 < len(body) and body[index + 1][1] == "(":
            close = matching_paren(body, index + 1)
            if close is not None:
                inner = code[body[index + 1][3]:body[close][2]]
                return "invert", code[:body[index + 1][2]] + "(!(" + inner + "))" + code[body[close][3]:]
            break

    target = assignment_index(body, body_levels)
    rhs_from = target + 1 if target is not None else 0
    if target is None and body and body[0][1] in ("if", "for", "case", "unique", "priority"):
        return None

    # Swapped operator
    for index in range(rhs_from, len(body)):
        kind, value, start, end = body[index]
        square, _ = body_levels[index]
        if kind == "op" and value in SWAP and square == 0 and is_binary(body, index):
            return "swap", code[:start] + SWAP[value] + code[end:]

    # Off-by-one constant
    for index in range(rhs_from, len(body)):
        kind, value, start, end = body[index]
        square, _ = body_levels[index]
        following = body[index + 1][1] if index + 1 < len(body) else ""
        if square or following in ("{", "'", "'{"):
            continue
        if kind == "sized" and re.search(r"'[sS]?[dD]", value):
            width, number = re.match(r"^(.*'[sS]?[dD]\s*)([\d_]+)$", value).groups()
            return "constant", code[:start] + width + str(int(number.replace("_", "")) + 1) + code[end:]
        if kind == "decimal":
            return "constant", code[:start] + str(int(value.replace("_", "")) + 1) + code[end:]

    # Stuck bits
    if target is not None and body[-1][1] == ";":
        rhs = code[body[rhs_from][2]:body[-1][2]].strip()
        if not rhs.startswith("'{"):
            stuck = "'1" if ZERO.match(rhs) or rhs in zero_names else "'0"
            if lhs_enum:
                stuck = lhs_enum + "'(" + stuck + ")"
            return "stuck", code[:body[rhs_from][2]] + stuck + code[body[-1][2]:]

    # Dropped term
    for index in range(rhs_from, len(body) - 1):
        kind, value, start, _ = body[index]
        square, _ = body_levels[index]
        if value in ("+", "|", "||") and square == 0 and is_binary(body, index):
            following = index + 1
            if body[following][1] == "(":
                following = matching_paren(body, following)
                if following is None:
                    return None
            return "drop", code[:start].rstrip() + code[body[following][3]:]
    return None


def classify(code, operator, signals):
    tokens = tokenize(code) or []
    label = CASE_LABEL.match(code.lstrip())
    if label:
        tokens = [token for token in tokens if token[2] >= len(code) - len(code.lstrip()) + label.end()]
    values = [value for _, value, _, _ in tokens]
    if operator == "invert" or "if" in values or "case" in values:
        return "control"
    target = assignment_index(tokens, depths(tokens))
    rhs = tokens[target + 1:] if target is not None else tokens
    if any(value in COMPARE or value in LOGICAL for _, value, _, _ in rhs):
        return "control"
    if target is None:
        return "datapath"

    # Flags and states
    lhs = [value for _, value, _, _ in tokens[:target] if value != "assign"]
    base = lhs[0]
    indices = 0
    for value in lhs[1:]:
        if value == ".":
            break
        indices += value == "["
    if base in signals and "." not in lhs:
        kind, dims, _ = signals[base]
        if kind == "enum" or (kind == "bit" and dims == indices):
            return "control"
        return "datapath"
    names = [value for value in lhs if re.match(r"^[A-Za-z_]\w*$", value)]
    return "control" if CONTROL_NAME.search(names[-1]) else "datapath"


def declared_signals(lines, package_enums):
    signals = {}
    enums = set(package_enums)
    source = "\n".join(lines)
    for match in re.finditer(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", source):
        enums.add(match.group(1))
    declaration = re.compile(
        r"^\s*(?:(?:input|output|inout)\s+)?(\w+)\s*(?:signed\s*)?((?:\[[^\]]*\]\s*)*)"
        r"([A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)\s*(?:\[[^\]]*\]\s*)*[;,]?\s*$")
    for line in lines:
        code, _ = strip_comment(line, False)
        match = declaration.match(code)
        if not match or match.group(1) in KEYWORDS - {"logic"}:
            continue
        kind = "enum" if match.group(1) in enums else "bit" if match.group(1) in ("logic", "bit", "wire", "reg") else "other"
        for name in match.group(3).split(","):
            signals[name.strip()] = (kind, match.group(2).count("["), match.group(1))
    return signals


def lhs_enum_type(code, signals):
    match = re.match(r"^\s*(?:[A-Za-z_]\w*\s*:\s*)?(\w+)(\s*\[[^\]]*\])*\s*<?=(?!=)", code)
    if match and signals.get(match.group(1), ("", 0, ""))[0] == "enum":
        return signals[match.group(1)][2]
    return None


# CANDIDATES
def candidates(unit, patterns, test, package_enums, package_zeros):
    files = sorted({path for pattern in patterns for path in glob.glob(pattern)})
    rows = []
    for path in files:
        with open(path) as handle:
            source = handle.read()
        signals = declared_signals(source.split("\n"), package_enums)
        zero_names = zero_members(source) | package_zeros
        for number, text in logic_lines(path):
            code, _ = strip_comment(text, False)
            code = code.rstrip()
            if not text.startswith(code):
                continue
            tail = text[len(code):]
            if re.match(r"^\s*(end\s+else\s+)?if\s*\(\s*!\s*rst_ni\s*\)", code):
                continue
            result = mutate(code, lhs_enum_type(code, signals), zero_names)
            if result is None:
                continue
            operator, new = result
            rows.append({
                "unit": unit, "file": path, "line": str(number), "operator": operator,
                "class": classify(code, operator, signals), "old": text.strip(), "new": (new + tail).strip(),
                "test": test, "waiver": "",
            })
    return rows


def apportion(total, weights, floor):
    """Largest-remainder split of total over weights, at least floor where the weight allows."""
    shares = {key: (floor if weight else 0) for key, weight in weights.items()}
    rest = total - sum(shares.values())
    if rest < 0:
        sys.exit("mutants_draw: more units than rows")
    weight_sum = sum(weights.values())
    exact = {key: rest * weight / weight_sum for key, weight in weights.items()}
    for key in shares:
        shares[key] += int(exact[key])
    order = sorted(weights, key=lambda key: exact[key] - int(exact[key]), reverse=True)
    for key in order[:total - sum(shares.values())]:
        shares[key] += 1
    return shares


def split_classes(quota, pools, control_total):
    """Control rows per unit, proportional within each unit and summing to control_total."""
    bounds = {}
    ideal = {}
    for unit, count in quota.items():
        control, datapath = len(pools[unit]["control"]), len(pools[unit]["datapath"])
        bounds[unit] = (max(0, count - datapath), min(count, control))
        ideal[unit] = count * control / max(control + datapath, 1)
    scale = control_total / max(sum(ideal.values()), 1e-9)
    split = {unit: min(max(round(ideal[unit] * scale), bounds[unit][0]), bounds[unit][1]) for unit in quota}
    while sum(split.values()) != control_total:
        step = 1 if sum(split.values()) < control_total else -1
        movable = [unit for unit in quota if bounds[unit][0] <= split[unit] + step <= bounds[unit][1]]
        if not movable:
            sys.exit("mutants_draw: not enough lines of one class")
        unit = max(movable, key=lambda unit: step * (ideal[unit] * scale - split[unit]))
        split[unit] += step
    return split


def random_source(seed, directory):
    """A fixed byte stream from the seed string, for shuf --random-source."""
    path = os.path.join(directory, "random-source")
    with open(path, "wb") as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuffled(items, source):
    keys = "".join(f"{index}\n" for index in range(len(items)))
    output = subprocess.run(["shuf", f"--random-source={source}"], input=keys, text=True,
                            capture_output=True, check=True).stdout
    return [items[int(key)] for key in output.split()]


# TABLE
def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into the mutant table.")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", required=True, help="string the shuffle is drawn from")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", help="comma-separated unit names, default all")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    options = parser.parse_args()

    selected = [unit for unit in UNITS if not options.units or unit[0] in options.units.split(",")]
    if options.units and len(selected) != len(options.units.split(",")):
        sys.exit("mutants_draw: unknown unit in --units")

    existing = read_table(options.table) if os.path.exists(options.table) else []
    if existing and not options.append:
        sys.exit(f"mutants_draw: {options.table} exists, later draws use --append and a new seed")
    if options.append and not os.path.exists(options.table):
        sys.exit(f"mutants_draw: {options.table} not found for --append")
    taken = {(row["file"], row["line"]) for row in existing}

    with open("rtl/hrt_pkg.sv") as handle:
        package = handle.read()
    package_enums = set(re.findall(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", package))
    package_zeros = zero_members(package)

    # Candidate pools
    pools = {}
    for unit, patterns, tests in selected:
        rows = [row for row in candidates(unit, patterns, test_for(tests), package_enums, package_zeros)
                if (row["file"], row["line"]) not in taken]
        if not rows:
            sys.exit(f"mutants_draw: unit {unit} has no candidate lines")
        pools[unit] = {"control": [row for row in rows if row["class"] == "control"],
                       "datapath": [row for row in rows if row["class"] == "datapath"]}

    if options.list:
        for unit in pools:
            for kind in ("control", "datapath"):
                for row in pools[unit][kind]:
                    print("\t".join(row[column] for column in COLUMNS[1:9]))
        for unit in pools:
            print(f"# {unit}: {len(pools[unit]['control'])} control, "
                  f"{len(pools[unit]['datapath'])} datapath", file=sys.stderr)
        return

    # Quotas
    weights = {unit: len(pool["control"]) + len(pool["datapath"]) for unit, pool in pools.items()}
    quota = apportion(options.count, weights, 1)
    control = split_classes(quota, pools, options.count // 2)

    # Draw
    with tempfile.TemporaryDirectory(prefix="mutants-draw-") as directory:
        source = random_source(options.seed, directory)
        drawn = []
        for unit in pools:
            wanted = {"control": control[unit], "datapath": quota[unit] - control[unit]}
            for kind in ("control", "datapath"):
                drawn += shuffled(pools[unit][kind], source)[:wanted[kind]]

    numbers = [int(row["id"].lstrip("m")) for row in existing]
    next_id = max(numbers, default=0) + 1
    drawn.sort(key=lambda row: ([unit for unit, _, _ in UNITS].index(row["unit"]), row["file"], int(row["line"])))

    # Append only
    os.makedirs(os.path.dirname(options.table) or ".", exist_ok=True)
    with open(options.table, "a") as handle:
        if not existing:
            handle.write(BANNER + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        units = f", units {options.units}" if options.units else ""
        handle.write(f"# draw of {len(drawn)} rows, seed {options.seed}{units}\n")
        for offset, row in enumerate(drawn):
            row["id"] = f"m{next_id + offset:02d}"
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(drawn)} rows added to {options.table}: "
          + ", ".join(f"{unit} {quota[unit]}" for unit in pools))


if __name__ == "__main__":
    main()
