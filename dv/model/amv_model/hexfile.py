"""Hex word files"""

from pathlib import Path


def write_words(path, words, header, width=32):
    """Write one word a line as hex, after a one-line // header."""
    digits = (width + 3) // 4
    mask = (1 << width) - 1
    lines = [f"// {header}"]
    lines.extend(f"{int(word) & mask:0{digits}x}" for word in words)
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    Path(path).write_text("\n".join(lines) + "\n")


def read_words(path):
    """Return (header, words) of a hex word file."""
    header = ""
    words = []
    for line in Path(path).read_text().splitlines():
        text = line.strip()
        if text.startswith("//"):
            if not words and not header:
                header = text[2:].strip()
            continue
        if text:
            words.append(int(text, 16))
    return header, words
