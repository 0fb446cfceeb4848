#!/bin/sh
# With equal fast and slow optimization levels the two precompiled headers of a
# Verilator build have the same compiler command, and gcc never writes a header
# the same way twice. The slow header is cached in a namespace of its own, so a
# later build gets back the header that its cached objects were compiled with.
case " $* " in
  *".slow.gch "*) export CCACHE_NAMESPACE=slow-header ;;
esac
exec ccache "$@"
