# =============================================================================
# conftest.py
# Collection limits and the summary of measured targets
# =============================================================================

collect_ignore = ["tests", "tb", "model"]

TARGETS = {
    "ar_to_tx_header": ("AR handshake to first TX header beat, idle port", "<= 6", lambda value: value <= 6),
    "last_cpl_to_rlast": ("last completion beat to RLAST, reads of at most two beats", "<= 4",
                          lambda value: value <= 4),
    "rx_accept_ratio_port0": ("RX beats accepted over line-rate beats, port 0", ">= 94 %",
                              lambda value: value >= 94.0),
    "rx_accept_ratio_port1": ("RX beats accepted over line-rate beats, port 1", ">= 94 %",
                              lambda value: value >= 94.0),
    "memwr_rx_accept_ratio": ("RX beats accepted over line-rate beats, back-to-back MemWr", ">= 94 %",
                              lambda value: value >= 94.0),
}


def pytest_terminal_summary(terminalreporter):
    try:
        from test_top import METRICS
    except ImportError:
        return
    if not METRICS:
        return
    grouped = {}
    for record in METRICS:
        name = record["name"]
        base = "last_cpl_to_rlast_long" if name.startswith("last_cpl_to_rlast_") else name
        grouped.setdefault(base, []).append(record)
    terminalreporter.section("measured targets")
    for name, records in sorted(grouped.items()):
        cases = sorted({record["case"] for record in records})
        if name == "last_cpl_to_rlast_long":
            by_beats = {}
            for record in records:
                beats = int(record["name"].rsplit("_", 2)[1])
                by_beats[beats] = max(by_beats.get(beats, 0), record["value"])
            shown = ", ".join(f"{beats} beats: {value}" for beats, value in sorted(by_beats.items()))
            terminalreporter.write_line(f"longer reads, last completion beat to RLAST (max cycles): {shown}")
            continue
        kind = records[0]["kind"]
        values = [record["value"] for record in records]
        value = min(values) if kind == "min" else max(values)
        unit = records[0]["unit"]
        label, target, passed = TARGETS.get(name, (name, "", None))
        verdict = "" if passed is None else ("met" if passed(value) else "MISSED")
        terminalreporter.write_line(
            f"{label}: {value} {unit} ({'min' if kind == 'min' else 'max'} over {len(cases)} runs) "
            f"target {target} {verdict}"
        )
