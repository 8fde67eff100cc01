#!/usr/bin/env python3
import hashlib
import re
import sys

# The frontend names every instance body after its instance path, numbers internal nets from one
# counter for the whole design and writes declarations in hash order. A body is therefore compared
# with its internal numbers replaced by their rank and its statements sorted. The renaming is one
# to one, so two bodies only compare equal when their netlists are the same.
SERIAL = re.compile(r"(?<=\$)\d+")
PRIVATE = re.compile(r"\$\S+")


def canonical(statements):
    # numbers are ranked within each name pattern, because the frontend draws them from more than
    # one counter
    serials = {}
    for text in statements:
        for name in PRIVATE.findall(text):
            serials.setdefault(SERIAL.sub("#", name), set()).update(map(int, SERIAL.findall(name)))
    rank = {}
    for pattern, numbers in serials.items():
        rank[pattern] = {str(number): str(index) for index, number in enumerate(sorted(numbers))}

    def renumber(match):
        table = rank[SERIAL.sub("#", match.group(0))]
        return SERIAL.sub(lambda number: "#" + table[number.group(0)], match.group(0))

    return sorted(PRIVATE.sub(renumber, text) for text in statements)


def read_modules(path):
    bodies = {}
    name = None
    with open(path) as dump:
        for line in dump:
            if line.startswith("module "):
                name = line.split()[1][1:]
                statements = []
                pending = ""
                depth = 0
            elif line.rstrip("\n") == "end":
                if name is None or depth != 0:
                    sys.exit(f"merge_copies: unmatched end in {path}")
                bodies[name] = statements
                name = None
            elif name is not None:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] in ("cell", "process", "switch"):
                    depth += 1
                pending += line
                if fields[0] == "end":
                    depth -= 1
                if depth == 0 and fields[0] != "attribute":
                    statements.append(pending)
                    pending = ""
    if name is not None:
        sys.exit(f"merge_copies: module {name} is not closed in {path}")
    if not bodies:
        sys.exit(f"merge_copies: no module in {path}")
    return bodies


INSTANCE = re.compile(r"^(  cell )\\(\S+)", re.M)


def module_hashes(path):
    bodies = read_modules(path)
    hashes = {}

    # an instance is compared by the content of its module, not by its name
    def resolve(module):
        if module not in hashes:
            def child(match):
                if match.group(2) in bodies:
                    return match.group(1) + "@" + resolve(match.group(2))
                return match.group(0)

            texts = canonical([INSTANCE.sub(child, text) for text in bodies[module]])
            hashes[module] = hashlib.sha256("".join(texts).encode()).hexdigest()
        return hashes[module]

    for module in bodies:
        resolve(module)
    return hashes


def main():
    hashes = module_hashes(sys.argv[1])

    # copies of one body, by definition name and content
    classes = {}
    for name in sorted(hashes):
        definition = name.split("$", 1)[0]
        classes.setdefault((definition, hashes[name]), []).append(name)

    per_definition = {}
    for definition, _ in classes:
        per_definition[definition] = per_definition.get(definition, 0) + 1

    # one line per kept body: its new name, then its current name and the names of its copies
    for (definition, _), names in sorted(classes.items()):
        if len(names) == 1 and "$" not in names[0]:
            continue
        if per_definition[definition] == 1 and definition not in hashes:
            target = definition
        else:
            target = names[0]
        print(" ".join("{" + name + "}" for name in [target] + names))


if __name__ == "__main__":
    main()
