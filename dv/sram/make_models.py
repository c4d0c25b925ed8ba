#!/usr/bin/env python3
# =============================================================================
# make_models.py  Writes the per-macro simulation model shells
# =============================================================================

"""Write one shell per two-port IHP SG13G2 SRAM macro around
cq_sram_2p_macro_model, with the pin names and order of the macro."""

import pathlib
import subprocess

# Name, words, width and whether the macro has bit masks and BIST pins
MACROS = [
    ("RM_IHPSG13_2P_64x22_c2", 64, 22, False),
    ("RM_IHPSG13_2P_64x32_c2", 64, 32, False),
    ("RM_IHPSG13_2P_256x8_c2_bm_bist", 256, 8, True),
    ("RM_IHPSG13_2P_256x16_c2_bm_bist", 256, 16, True),
    ("RM_IHPSG13_2P_256x32_c2_bm_bist", 256, 32, True),
    ("RM_IHPSG13_2P_512x8_c2_bm_bist", 512, 8, True),
    ("RM_IHPSG13_2P_512x16_c2_bm_bist", 512, 16, True),
    ("RM_IHPSG13_2P_512x32_c2_bm_bist", 512, 32, True),
    ("RM_IHPSG13_2P_1024x16_c2_bm_bist", 1024, 16, True),
    ("RM_IHPSG13_2P_1024x32_c2_bm_bist", 1024, 32, True),
]

RULE = "// " + "=" * 77


def pins(words, width, bist):
    """Pins of one port as (direction, width, name), in the macro's order."""
    address = (words - 1).bit_length()
    result = [
        ("input", 1, "CLK"),
        ("input", 1, "MEN"),
        ("input", 1, "WEN"),
        ("input", 1, "REN"),
        ("input", address, "ADDR"),
        ("input", width, "DIN"),
        ("input", 1, "DLY"),
        ("output", width, "DOUT"),
    ]
    if bist:
        result += [
            ("input", width, "BM"),
            ("input", 1, "BIST_CLK"),
            ("input", 1, "BIST_EN"),
            ("input", 1, "BIST_MEN"),
            ("input", 1, "BIST_WEN"),
            ("input", 1, "BIST_REN"),
            ("input", address, "BIST_ADDR"),
            ("input", width, "BIST_DIN"),
            ("input", width, "BIST_BM"),
        ]
    return result


def connections(port, words, width, bist):
    """Model pin connections of one port, tied off where the macro lacks pins."""
    address = (words - 1).bit_length()
    names = [name for _, _, name in pins(words, width, bist)]
    tied = {
        "BM": f"{{{width}{{1'b1}}}}",
        "BIST_CLK": "1'b0",
        "BIST_EN": "1'b0",
        "BIST_MEN": "1'b0",
        "BIST_WEN": "1'b0",
        "BIST_REN": "1'b0",
        "BIST_ADDR": f"{{{address}{{1'b0}}}}",
        "BIST_DIN": f"{{{width}{{1'b0}}}}",
        "BIST_BM": f"{{{width}{{1'b0}}}}",
    }
    order = ["CLK", "MEN", "WEN", "REN", "ADDR", "DIN", "BM", "DLY", "DOUT",
             "BIST_EN", "BIST_CLK", "BIST_MEN", "BIST_WEN", "BIST_REN",
             "BIST_ADDR", "BIST_DIN", "BIST_BM"]
    result = []
    for name in order:
        source = f"{port}_{name}" if name in names else tied[name]
        result.append((f"{port.lower()}_{name.lower()}", source))
    return result


def shell(name, words, width, bist):
    lines = [
        RULE,
        f"// {name}.sv  {words}x{width} two-port macro model",
        RULE,
        "",
        "// Written by dv/sram/make_models.py, which is edited instead of this file",
        "",
        f"module {name} (",
    ]
    declarations = []
    for port in ("A", "B"):
        for direction, size, pin in pins(words, width, bist):
            kind = "output" if direction == "output" else "input "
            vector = f"[{size - 1}:0]" if size > 1 else ""
            declarations.append(f"    {kind} logic {vector:>7} {port}_{pin}")
    lines.append(",\n".join(declarations))
    lines += [
        ");",
        "",
        "  cq_sram_2p_macro_model #(",
        f"      .WORDS({words}),",
        f"      .WIDTH({width})",
        "  ) u_model (",
    ]
    ports = connections("A", words, width, bist) + connections("B", words, width, bist)
    widest = max(len(pin) for pin, _ in ports)
    lines.append(",\n".join(f"      .{pin:<{widest}}({source})" for pin, source in ports))
    lines += [
        "  );",
        "",
        "endmodule",
        "",
    ]
    return formatted("\n".join(lines))


def formatted(text):
    """The text as Verible formats it, so that the shells need no hand edits."""
    result = subprocess.run(["verible-verilog-format", "-"], input=text,
                            capture_output=True, text=True, check=True)
    return result.stdout


def main():
    folder = pathlib.Path(__file__).resolve().parent
    for name, words, width, bist in MACROS:
        (folder / f"{name}.sv").write_text(shell(name, words, width, bist))
    listing = [
        RULE,
        "// sram_models.f  Simulation models of the two-port SRAM macros",
        RULE,
        "dv/sram/cq_sram_2p_macro_model.sv",
        "dv/sram/cq_sram_2p_row_check.sv",
    ]
    listing += [f"dv/sram/{name}.sv" for name, _, _, _ in MACROS]
    (folder / "sram_models.f").write_text("\n".join(listing) + "\n")


if __name__ == "__main__":
    main()
