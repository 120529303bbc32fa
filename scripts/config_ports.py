#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys

PACKAGE = "hrt_pkg"
WHOLE = "hrt_cfg_t"
WINDOW = "hrt_win_t"
CONFIG_UNIT = re.compile(r"hrt_config(_\w+)?$")
IDENT = r"[A-Za-z_]\w*"
CONDITIONALS = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b.*$", re.M)


class Failure(Exception):
    pass


class Source:
    """One file with its comments blanked, its lint pragmas and line starts."""

    PRAGMA = re.compile(r"verilator\s+(lint_off|lint_on|lint_save|lint_restore)\b\s*(-rule\s+)?(\w*)")

    def __init__(self, path):
        self.path = path
        try:
            with open(path, encoding="utf-8") as handle:
                self.text = handle.read()
        except OSError as error:
            raise Failure(f"{path}: cannot read ({error.strerror})") from error
        self.code, pragmas = self.blank_comments(self.text)
        self.lines = [0] + [m.end() for m in re.finditer(r"\n", self.text)]
        self.off_spans = self.unused_spans(pragmas)

    @classmethod
    def blank_comments(cls, text):
        code = list(text)
        pragmas = []
        index = 0
        while index < len(text):
            if text.startswith("//", index) or text.startswith("/*", index):
                end = text.find("\n", index) if text[index + 1] == "/" else text.find("*/", index + 2) + 2
                if end < index + 2:
                    end = len(text)
                match = cls.PRAGMA.search(text, index, end)
                if match:
                    pragmas.append((index, match.group(1), match.group(3)))
                for position in range(index, end):
                    if code[position] != "\n":
                        code[position] = " "
                index = end
            elif text[index] == '"':
                end = index + 1
                while end < len(text) and text[end] != '"':
                    end += 2 if text[end] == "\\" else 1
                index = end + 1
            else:
                index += 1
        return "".join(code), pragmas

    def unused_spans(self, pragmas):
        # A lint_off without a rule, or of UNUSED, covers UNUSEDSIGNAL as well
        spans, saved, start = [], [], None
        for offset, action, rule in pragmas:
            covers = rule in ("", "UNUSED", "UNUSEDSIGNAL")
            if action == "lint_save":
                saved.append(start)
            elif action == "lint_restore":
                restored = saved.pop() if saved else None
                if start is not None and restored is None:
                    spans.append((start, offset))
                    start = None
                elif start is None and restored is not None:
                    start = offset
            elif action == "lint_off" and covers and start is None:
                start = offset
            elif action == "lint_on" and covers and start is not None:
                spans.append((start, offset))
                start = None
        if start is not None:
            spans.append((start, len(self.text)))
        return spans

    def waived(self, offset):
        return any(start <= offset < end for start, end in self.off_spans)

    def line(self, offset):
        low, high = 0, len(self.lines) - 1
        while low < high:
            middle = (low + high + 1) // 2
            if self.lines[middle] <= offset:
                low = middle
            else:
                high = middle - 1
        return low + 1


def closing(code, start):
    """Offset just past the bracket that closes the one at start."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(start, len(code)):
        char = code[index]
        if char in pairs:
            stack.append(pairs[char])
        elif char in ")]}":
            if not stack or stack.pop() != char:
                break
            if not stack:
                return index + 1
    return -1


def split_items(code, first, last):
    """Items of a bracketed list between first and last, split at top-level commas."""
    items, depth, start = [], 0, first
    for index in range(first, last):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "," and depth == 0:
            items.append((start, index))
            start = index + 1
    items.append((start, last))
    return [(a, b) for a, b in items if code[a:b].strip()]


def bare(name):
    return name.split("::")[-1]


# PACKAGE
def read_package(source):
    code = source.code
    types = {}
    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{", code):
        body_end = closing(code, match.end() - 1)
        if body_end < 0:
            raise Failure(f"{source.path}:{source.line(match.start())}: unclosed struct")
        name = re.match(r"\s*(" + IDENT + r")\s*;", code[body_end:])
        if not name:
            raise Failure(f"{source.path}:{source.line(body_end)}: struct without a type name")
        fields = []
        for declaration in code[match.end():body_end - 1].split(";"):
            if not declaration.strip():
                continue
            field = re.search(r"(" + IDENT + r")\s*$", declaration.strip())
            head = re.match(r"\s*(" + IDENT + r"(?:::" + IDENT + r")?)", declaration)
            if not field or not head:
                raise Failure(f"{source.path}: unparsed field '{declaration.strip()}' in {name.group(1)}")
            fields.append((bare(head.group(1)), field.group(1)))
        types[name.group(1)] = fields
    if WHOLE not in types:
        raise Failure(f"{source.path}: no packed struct {WHOLE}")
    members = {}
    for member_type, member in types[WHOLE]:
        if member_type not in types:
            raise Failure(f"{source.path}: member {member} of {WHOLE} is not a struct of the package")
        members[member] = member_type
    if not members:
        raise Failure(f"{source.path}: {WHOLE} has no members")
    return members


# MODULE HEADERS
class Port:
    def __init__(self, module, direction, type_name, name, offset, waived):
        self.module, self.direction, self.type_name = module, direction, type_name
        self.name, self.offset, self.waived = name, offset, waived


class Module:
    def __init__(self, name, source, offset):
        self.name, self.source, self.offset = name, source, offset
        self.type_params = {}
        self.ports = []
        self.body = (0, 0)

    def resolve(self, type_name):
        seen = set()
        while type_name in self.type_params and type_name not in seen:
            seen.add(type_name)
            type_name = self.type_params[type_name]
        return type_name


PARAM_TYPE = re.compile(r"^(?:(?:parameter|localparam)\s+)?type\s+(" + IDENT + r")\s*(?:=\s*(.+))?$", re.S)
PARAM_VALUE = re.compile(r"^(?:(?:parameter|localparam)\s+)?(?:.+\s)?(" + IDENT + r")\s*(?:\[[^\]]*\]\s*)*(?:=\s*.+)?$",
                         re.S)
PARAM_NEXT = re.compile(r"^(" + IDENT + r")\s*=\s*(.+)$", re.S)
PORT = re.compile(
    r"^(?:(input|output|inout|ref)\s+)?(?:(?:wire|var|tri)\s+)?"
    r"(?:(" + IDENT + r"(?:::" + IDENT + r")?)(?:\s+(?:signed|unsigned))?\s+)?"
    r"((?:\[[^\]]*\]\s*)*)(" + IDENT + r")\s*((?:\[[^\]]*\]\s*)*)(?:=\s*.+)?$", re.S)
STATEMENTS = {"assign", "return", "begin", "end", "else", "if", "for", "case", "always", "always_ff", "always_comb",
              "always_latch", "initial", "final", "assert", "assume", "cover", "default", "import", "typedef"}
KEYWORDS = {"input", "output", "inout", "ref", "wire", "var", "tri", "signed", "unsigned", "parameter",
            "localparam", "type"}


def item_text(code, first, last):
    return CONDITIONALS.sub(" ", code[first:last]).strip()


def read_modules(source):
    code = source.code
    modules = []
    for match in re.finditer(r"^\s*module\s+(?:automatic\s+|static\s+)?(" + IDENT + r")", code, re.M):
        module = Module(match.group(1), source, match.start(1))
        where = f"{source.path}:{source.line(match.start(1))}"
        position = match.end()
        while True:
            imported = re.match(r"\s*import\s+[^;]*;", code[position:])
            if not imported:
                break
            position += imported.end()
        rest = re.match(r"\s*", code[position:])
        position += rest.end()
        if code.startswith("#", position):
            open_paren = code.find("(", position)
            if code[position + 1:open_paren].strip():
                raise Failure(f"{where}: unparsed parameter list of {module.name}")
            close = closing(code, open_paren)
            if close < 0:
                raise Failure(f"{where}: unclosed parameter list of {module.name}")
            read_parameters(module, code, open_paren + 1, close - 1, where)
            position = close + re.match(r"\s*", code[close:]).end()
        if code.startswith("(", position):
            close = closing(code, position)
            if close < 0:
                raise Failure(f"{where}: unclosed port list of {module.name}")
            read_ports(module, source, position + 1, close - 1, where)
            position = close + re.match(r"\s*", code[close:]).end()
        if not code.startswith(";", position):
            raise Failure(f"{where}: header of {module.name} does not end in ';'")
        end = re.compile(r"\bendmodule\b").search(code, position)
        if not end:
            raise Failure(f"{where}: {module.name} has no endmodule")
        module.body = (position + 1, end.start())
        modules.append(module)
    return modules


def read_parameters(module, code, first, last, where):
    kind = None
    for start, end in split_items(code, first, last):
        text = item_text(code, start, end)
        typed = PARAM_TYPE.match(text)
        following = PARAM_NEXT.match(text)
        if typed:
            kind = "type"
            if typed.group(2) is not None:
                module.type_params[typed.group(1)] = default_type(typed.group(2), where, typed.group(1))
            else:
                module.type_params[typed.group(1)] = typed.group(1)
        elif following and kind == "type":
            module.type_params[following.group(1)] = default_type(following.group(2), where, following.group(1))
        elif PARAM_VALUE.match(text):
            kind = "value"
        else:
            raise Failure(f"{where}: unparsed parameter '{' '.join(text.split())}' of {module.name}")


def default_type(text, where, name):
    text = text.strip()
    if not re.fullmatch(IDENT + r"(?:::" + IDENT + r")?", text):
        raise Failure(f"{where}: default of type parameter {name} is not a type name ('{text}')")
    return bare(text)


def read_ports(module, source, first, last, where):
    code = source.code
    direction, type_name = None, None
    for start, end in split_items(code, first, last):
        text = item_text(code, start, end)
        match = PORT.match(text)
        if not match or match.group(4) in KEYWORDS:
            raise Failure(f"{where}: unparsed port '{' '.join(text.split())}' of {module.name}")
        if match.group(1):
            direction = match.group(1)
            type_name = bare(match.group(2)) if match.group(2) else "logic"
        elif match.group(2):
            type_name = bare(match.group(2))
        if direction is None:
            raise Failure(f"{where}: port {match.group(4)} of {module.name} has no direction")
        name_offset = start + code[start:end].rfind(match.group(4))
        module.ports.append(Port(module, direction, type_name, match.group(4), name_offset,
                                 source.waived(name_offset)))


# RULES
def config_type(module, type_name, config_types):
    resolved = module.resolve(type_name)
    return (resolved in config_types or resolved == WINDOW or type_name in ("cfg_t", "win_t")
            or type_name.endswith("_cfg_t"))


def declarations(code, name=IDENT):
    """Type and name of each declaration statement in a module body."""
    pattern = r"(?:^|;)\s*(" + IDENT + r"(?:::" + IDENT + r")?)\s+(?:\[[^\]]*\]\s*)*(" + name + r")\s*[;,=\[]"
    for match in re.finditer(pattern, code, re.M):
        if match.group(1) not in STATEMENTS:
            yield bare(match.group(1)), match.group(2)


def declared_type(module, name):
    code = module.source.code[module.body[0]:module.body[1]]
    for type_name, _ in declarations(code, name):
        return type_name
    for port in module.ports:
        if port.name == name:
            return port.type_name
    return None


def override_type(parent, value, members):
    """Type that an instance parameter override names, or None if it cannot be told."""
    value = " ".join(value.split())
    if re.fullmatch(IDENT + r"(?:::" + IDENT + r")?", value):
        return parent.resolve(bare(value))
    taken = re.fullmatch(r"type\s*\(\s*(" + IDENT + r")((?:\s*\.\s*" + IDENT + r")*)\s*\)", value)
    if not taken:
        return None
    declared = declared_type(parent, taken.group(1))
    if declared is None:
        return None
    resolved = parent.resolve(declared)
    path = [part.strip() for part in taken.group(2).split(".") if part.strip()]
    if not path:
        return resolved
    if resolved == WHOLE and len(path) == 1 and path[0] in members:
        return members[path[0]]
    return None


def instances(module, by_name):
    """Each instance in a module body: child module, parameter list span and port list span."""
    code = module.source.code
    first, last = module.body
    found = []
    for match in re.finditer(r"\b(" + IDENT + r")\s*(#\s*\()?", code[first:last]):
        child = by_name.get(match.group(1))
        if child is None:
            continue
        position = first + match.end()
        parameters = None
        if match.group(2):
            close = closing(code, position - 1)
            if close < 0:
                continue
            parameters = (position, close - 1)
            position = close
        named = re.compile(r"\s*" + IDENT + r"\s*(?:\[[^\]]*\]\s*)*\(").match(code, position)
        if not named:
            continue
        close = closing(code, named.end() - 1)
        if close < 0:
            continue
        found.append((child, parameters, (named.end(), close - 1)))
    return found


def connections(code, span):
    for start, end in split_items(code, *span):
        named = re.fullmatch(r"\s*\.\s*(" + IDENT + r")\s*\((.*)\)\s*", code[start:end], re.S)
        if named:
            yield start, named.group(1), " ".join(named.group(2).split())


def trace_field_ports(modules, by_name, config_types):
    """Inputs fed from a configuration path, found from the parents' connections."""
    sources = {}
    for module in modules:
        roots = {port.name for port in module.ports
                 if port.direction == "input" and config_type(module, port.type_name, config_types)}
        code = module.source.code[module.body[0]:module.body[1]]
        for type_name, name in declarations(code):
            if config_type(module, type_name, config_types):
                roots.add(name)
        sources[module.name] = roots
    fed = set()
    changed = True
    while changed:
        changed = False
        for parent in modules:
            for child, _, ports in instances(parent, by_name):
                for _, name, expression in connections(parent.source.code, ports):
                    path = re.fullmatch(r"(" + IDENT + r")(?:\s*\.\s*" + IDENT + r"|\s*\[[^\]]*\])*", expression)
                    if not path or path.group(1) not in sources[parent.name]:
                        continue
                    port = next((p for p in child.ports if p.name == name and p.direction == "input"), None)
                    if port is not None and (child.name, name) not in fed:
                        fed.add((child.name, name))
                        sources[child.name].add(name)
                        changed = True
    return fed


def check_instances(modules, by_name, members, config_types, top):
    problems = []
    for parent in modules:
        source = parent.source
        for child, parameters, _ in instances(parent, by_name):
            if parameters is None:
                continue
            for start, name, value in connections(source.code, parameters):
                if name not in child.type_params or not config_type(child, name, config_types):
                    continue
                if not any(p.direction == "input" and p.type_name == name for p in child.ports):
                    continue
                resolved = override_type(parent, value, members)
                where = f"{source.path}:{source.line(start)}"
                if resolved is None:
                    problems.append(f"{where}: cannot tell the type that {parent.name} gives {child.name}.{name} "
                                    f"('{value}')")
                elif resolved == WHOLE and not CONFIG_UNIT.match(child.name) and child.name != top:
                    problems.append(f"{where}: {parent.name} hands {WHOLE} whole to {child.name} through {name}")
    return problems


def check_waiver_file(path, ported_files):
    problems = []
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        return [f"{path}: cannot read ({error.strerror})"]
    for number, line in enumerate(lines, 1):
        line = re.sub(r"//.*", "", line).strip()
        if not line.startswith("lint_off"):
            continue
        options = dict(re.findall(r"-(rule|file|match|lines)\s+(\"[^\"]*\"|\S+)", line))
        leftover = re.sub(r"-(rule|file|match|lines)\s+(\"[^\"]*\"|\S+)", "", line[len("lint_off"):]).strip()
        if leftover:
            problems.append(f"{path}:{number}: unparsed waiver '{line}'")
            continue
        rule = options.get("rule", "").strip('"')
        if rule not in ("", "UNUSED", "UNUSEDSIGNAL"):
            continue
        pattern = options.get("file", '"*"').strip('"')
        match = options.get("match", '"*"').strip('"')
        for file_path, ports in ported_files.items():
            if not fnmatch.fnmatchcase(file_path, pattern):
                continue
            for port in ports:
                message = f"Bits of signal are not used: '{port.name}'[0]"
                if fnmatch.fnmatchcase(message, match) or fnmatch.fnmatchcase(f"Signal is not used: '{port.name}'",
                                                                                match):
                    problems.append(f"{path}:{number}: waiver '{line}' covers configuration port "
                                    f"{port.module.name}.{port.name}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("filelist")
    parser.add_argument("--waivers")
    parser.add_argument("--top", default="hrt_pmc")
    args = parser.parse_args()

    try:
        with open(args.filelist, encoding="utf-8") as handle:
            paths = [line.strip() for line in handle if line.strip() and not line.strip().startswith(("//", "#"))]
        options = [path for path in paths if path.startswith(("+", "-"))]
        if options:
            raise Failure(f"{args.filelist}: option {options[0]} is not read by this check")
        sources = [Source(path) for path in paths]
        packages = [s for s in sources if re.search(r"^\s*package\s+" + PACKAGE + r"\s*;", s.code, re.M)]
        if len(packages) != 1:
            raise Failure(f"{args.filelist}: {len(packages)} files declare package {PACKAGE}, expected 1")
        members = read_package(packages[0])
        modules = [module for source in sources for module in read_modules(source)]
    except Failure as failure:
        print(f"config ports: {failure}")
        print("config ports: FAIL")
        return 1

    by_name = {module.name: module for module in modules}
    config_types = {WHOLE} | set(members.values())
    problems = []
    if args.top not in by_name:
        problems.append(f"{args.filelist}: top module {args.top} not found")

    # PORT RULES
    checked = []
    ported_files = {}
    fed = trace_field_ports(modules, by_name, config_types)
    for module in modules:
        for port in module.ports:
            if port.direction != "input":
                continue
            typed = config_type(module, port.type_name, config_types)
            if not typed and (module.name, port.name) not in fed:
                continue
            checked.append(port)
            ported_files.setdefault(module.source.path, []).append(port)
            where = f"{module.source.path}:{module.source.line(port.offset)}"
            what = f"{module.name}.{port.name} ({port.type_name})"
            if port.waived:
                problems.append(f"{where}: configuration input {what} sits inside a lint_off UNUSEDSIGNAL region")
            if (typed and module.resolve(port.type_name) == WHOLE and not CONFIG_UNIT.match(module.name)
                    and module.name != args.top):
                problems.append(f"{where}: {what} takes {WHOLE} whole outside the configuration unit and the top")

            # Body waivers, and the *unused* names that Verilator never reports
            first, last = module.body
            code = module.source.code
            waived_reads, sinks = [], []
            for use in re.finditer(r"\b" + port.name + r"\b", code[first:last]):
                offset = first + use.start()
                if module.source.waived(offset):
                    waived_reads.append(module.source.line(offset))
                statement = code[code.rfind(";", first, offset) + 1:offset]
                if re.search(r"\b\w*unused\w*\s*(\[[^\]]*\]\s*)*<?=", statement, re.I):
                    sinks.append(module.source.line(offset))
            if waived_reads:
                problems.append(f"{module.source.path}:{waived_reads[0]}: configuration input {what} is read inside "
                                f"a lint_off UNUSEDSIGNAL region ({len(waived_reads)} reads)")
            if sinks:
                problems.append(f"{module.source.path}:{sinks[0]}: configuration input {what} feeds a signal "
                                f"named unused")

    problems += check_instances(modules, by_name, members, config_types, args.top)
    if args.waivers:
        problems += check_waiver_file(args.waivers, ported_files)
    if not checked:
        problems.append(f"{args.filelist}: no configuration input found, so nothing was checked")

    for problem in problems:
        print(f"config ports: {problem}")
    whole = sorted({p.module.name for p in checked if p.module.resolve(p.type_name) == WHOLE})
    print(f"config ports: {len(checked)} configuration inputs of {len({p.module.name for p in checked})} modules "
          f"in {len(modules)} modules, {WHOLE} taken whole by {', '.join(whole) or 'none'}")
    print("config ports: FAIL" if problems else "config ports: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
