#!/usr/bin/env bash
# The Verilator runtime objects come out the same in every coverage build, so their compiles go
# through ccache and only the first build of a run pays for them. The model's own files differ
# between builds and are compiled directly, because caching them and their precompiled headers
# costs more than it saves. Without ccache every file is compiled directly.
source=${*: -1}
if [[ $source == */verilated*.cpp ]] && command -v ccache >/dev/null 2>&1; then
    exec ccache "$@"
fi
exec "$@"
