# Register-file macros behind the RAM wrapper

OUI_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
