#!/usr/bin/env python3
import re
import sys

# final values of the wrapper's captured outputs in a Yosys sim dump, every bit 0 or 1 to pass
NAMES = {
    "seen_valid": "m_rx_valid",
    "seen_irq": "irq",
    "seen_code": "m_pi_code",
    "seen_trim": "m_skew_trim",
    "seen_ready": "s_apb_pready",
    "seen_slverr": "s_apb_pslverr",
}
VAR = re.compile(r"\$var\s+\S+\s+(\d+)\s+(\S+)\s+(\S+)")


def main():
    signals = {}
    values = {}
    last_time = None
    with open(sys.argv[1]) as dump:
        for line in dump:
            line = line.strip()
            match = VAR.match(line)
            if match and match.group(3) in NAMES and match.group(2) not in signals:
                signals[match.group(2)] = (match.group(3), int(match.group(1)))
                continue
            if line.startswith("#"):
                last_time = int(line[1:])
            elif line.startswith("b"):
                value, code = line[1:].split()
                if code in signals:
                    values[code] = value
            elif line and line[0] in "01xz" and line[1:] in signals:
                values[line[1:]] = line[0]

    unknown_total = 0
    for code, (name, width) in signals.items():
        value = values.get(code)
        unknown = width if value is None else sum(1 for bit in value if bit in "xz")
        unknown_total += unknown
        verdict = "FAIL" if unknown else "known"
        print(f"{verdict} {NAMES[name]}: {width} bits, {unknown} unknown, {value}")
    if len(signals) != len(NAMES):
        print(f"FAIL {len(signals)} of {len(NAMES)} outputs found in {sys.argv[1]}")
        unknown_total += 1
    print(f"last step {last_time}")
    print("RESULT PASS" if unknown_total == 0 else "RESULT FAIL")
    return 0 if unknown_total == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
